# Lakebed-PKA build and test entry points

SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

export TMPDIR ?= /tmp

# Under make -j, Verilator's C++ build takes its jobs from make's own job
# slots, so that parallel builds share the cores instead of each starting JOBS
# compilers, and only the verilation itself runs on JOBS threads. Run alone, a
# build uses JOBS cores throughout.
VL_JOBS = $(if $(filter -j%,$(MAKEFLAGS)),--verilate-jobs $(JOBS),-j $(JOBS))

# Verilator's C++ goes through ccache where it is installed. A mutant run
# rebuilds its unit's testbench with one line changed, so nearly every object
# comes from the cache. The cache lives in the build folder and starts empty.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

RTL_DIR := rtl
BUILDS := full reduced formal

UNIT_TESTS :=
TOP_TESTS :=
CI_FIRST :=

# Targets of make ci. A fragment that adds a target to CI appends it here
# (CI_TARGETS += formal-ci), and CI_FIRST names the builds to start first.
CI_TARGETS := test mutants lint elab

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/top.mk
-include dv/campaign/campaign.mk
-include syn/syn.mk
-include scripts/mutants.mk
-include dv/detect/detect.mk
-include dv/cov/coverage.mk
-include dv/gate/gate.mk

.PHONY: all lint test elab synth clean

all: lint test elab

# Lint every shipped build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -I$(RTL_DIR) -f $(RTL_DIR)/lkb_$*.f --top-module lkb_top
	$(SLANG) -q -I$(RTL_DIR) -f $(RTL_DIR)/lkb_$*.f --top lkb_top
	@echo "lint $*: clean"

# Self-checking unit and top-level tests
test: $(UNIT_TESTS) $(TOP_TESTS)
	@echo "all test targets passed: $(UNIT_TESTS) $(TOP_TESTS)"

# Yosys reads the whole design: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	bash scripts/elab.sh $(RTL_DIR)/lkb_$*.f $(BUILD)/elab/$*.log

clean:
	rm -rf $(BUILD)

# What CI runs. The targets run side by side under make -j, and the longest
# builds come first.
.PHONY: ci
ci: $(CI_FIRST) $(CI_TARGETS)
	@echo "ci: $(CI_TARGETS) passed"
