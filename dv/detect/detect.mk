# Detection coverage of single stuck-at faults with kyupy: make detect-pe, detect, detect-sample
#
# Each unit fragment dv/detect/<unit>-unit.mk calls detect_unit and gives the rule of its trace.

DETECT_DIR := $(BUILD)/detect
DETECT_LIBS = $(filter-out %/fakeram7_2048x39.lib,$(SYN_WC_LIBS))
DETECT_JOBS ?= 3
DETECT_SAMPLE ?= 300
DETECT_SEED ?= 1
DETECT_PY ?= python3
DETECT_UNITS :=

# The trace recorders are built into the full-size top-level model, on its
# library PE. They write nothing unless a run names a trace file, so test-top
# runs the same model, and CI compiles it once.
DETECT_REC_SRC := $(sort $(wildcard dv/detect/*.sv))
DETECT_MODEL := $(BUILD)/top-full/Vlkb_tb_top
TOP_FULL_EXTRA += $(DETECT_REC_SRC)

$(DETECT_MODEL): $(DETECT_REC_SRC)

# $(1) unit, $(2) module, $(3) synthesis target. The unit fragment gives the rule of
# $(DETECT_DIR)/$(1).trace, and the spec is dv/detect/$(1).json. A stopped detect-$(1) resumes
# from $(DETECT_DIR)/$(1).results. A fragment may also set DETECT_DEPS_$(1) (more sources of
# the netlist) and DETECT_CUT_$(1) (a Yosys Tcl script run on the flat netlist).
#
# The netlist keeps the hierarchy of the duplicates, so it is flattened first, with no
# optimisation pass, because kyupy reads flat structural Verilog only. Flattening leaves chains
# of assignments between port aliases, and kyupy drops the links of a chain longer than two, so
# opt_clean -purge joins the aliases, with every cell kept so that no fault site is lost.
define detect_unit
DETECT_UNITS += $(1)
DETECT_NETLIST_$(1) := $$(abspath $$(BUILD))/syn/$(2)/results/asap7/$(2)/base/1_2_yosys.v

# Synthesis runs on one core for minutes, so CI starts it first
CI_FIRST += $$(DETECT_NETLIST_$(1))

$$(DETECT_NETLIST_$(1)): $$(TOP_RTL_DEPS) $$(wildcard syn/*) $$(DETECT_DEPS_$(1))
	$$(MAKE) $(3) || test -s $$@

$$(DETECT_DIR)/$(1)_flat.v: $$(DETECT_NETLIST_$(1)) $$(DETECT_CUT_$(1))
	@mkdir -p $$(@D)
	{ $$(foreach lib,$$(SYN_WC_LIBS),echo "read_liberty -lib $$(lib)";) \
	  echo "read_verilog $$<"; echo "hierarchy -top $(2)"; \
	  echo "setattr -mod -unset keep_hierarchy *"; echo "flatten"; echo "hierarchy -top $(2)"; \
	  $$(if $$(DETECT_CUT_$(1)),echo "tcl $$(abspath $$(DETECT_CUT_$(1)))";) \
	  echo "setattr -set keep 1 c:*"; echo "opt_clean -purge"; \
	  echo "write_verilog -noattr $$@"; } > $$(DETECT_DIR)/$(1)_flat.ys
	$$(YOSYS) -q -l $$(DETECT_DIR)/$(1)_flat.log $$(DETECT_DIR)/$(1)_flat.ys

DETECT_ARGS_$(1) = --netlist $$(DETECT_DIR)/$(1)_flat.v --liberty $$(DETECT_LIBS) \
  --techlib $$(DETECT_DIR)/$(1).tlib --trace $$(DETECT_DIR)/$(1).trace --spec dv/detect/$(1).json \
  --jobs $$(DETECT_JOBS)

.PHONY: detect-$(1) detect-sample-$(1)

detect-$(1): $$(DETECT_DIR)/$(1)_flat.v $$(DETECT_DIR)/$(1).trace
	$$(DETECT_PY) scripts/detect.py $$(DETECT_ARGS_$(1)) --report $$(DETECT_DIR)/$(1).report --machines 4096 \
	  --results $$(DETECT_DIR)/$(1).results

detect-sample-$(1): $$(DETECT_DIR)/$(1)_flat.v $$(DETECT_DIR)/$(1).trace
	@$$(DETECT_PY) scripts/detect.py $$(DETECT_ARGS_$(1)) --report $$(DETECT_DIR)/$(1)-sample.report \
	  --sample $$(DETECT_SAMPLE) --seed $$(DETECT_SEED) --machines 512; rc=$$$$?; \
	if [ $$$$rc -eq 2 ] && echo " $$(DETECT_KNOWN_MISS) " | grep -q " $(1) "; then \
	  echo "detect-sample-$(1): known issue, coverage target missed"; rc=0; fi; \
	exit $$$$rc
endef

# Units whose coverage misses the target, listed in doc/verification.rst. Their
# sample still has to run to its end and print its misses; only a missed target
# (exit code 2) is reported as a known issue instead of a failure.
DETECT_KNOWN_MISS :=

-include $(sort $(wildcard dv/detect/*-unit.mk))

.PHONY: detect detect-sample

# Every unit runs even when one misses the target, so that every list of misses is printed
detect:
	@failed=""; for unit in $(DETECT_UNITS); do \
	  $(MAKE) --no-print-directory detect-$$unit || failed="$$failed $$unit"; done; \
	if [ -n "$$failed" ]; then echo "detect: failed for$$failed"; exit 1; fi
	@echo "detect: every unit meets the detection target"

detect-sample: $(addprefix detect-sample-,$(DETECT_UNITS))
	@test -n "$(DETECT_UNITS)" || { echo "detect-sample: no unit fragments"; exit 1; }
	@echo "detect-sample: every sampled unit met the target or is a listed known issue ($(DETECT_KNOWN_MISS))"

# CI runs the sample with the unit and top-level tests
TOP_TESTS += detect-sample
