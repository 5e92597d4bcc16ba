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
# build uses JOBS cores throughout. Either way the C++ goes into JOBS files,
# because without --build-jobs Verilator compiles every file of the model on
# its own, and loading the precompiled header into each costs about a fifth
# more CPU time.
VL_JOBS = $(if $(filter -j%,$(MAKEFLAGS)),--verilate-jobs $(JOBS) --output-groups $(JOBS),-j $(JOBS))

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
# (CI_TARGETS += some-target), and CI_FIRST names the builds to start first.
# The tests of make test come in below, after the fragments.
CI_TARGETS := mutants lint elab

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

# make ci runs every test of make test once. The unit tests and the reduced
# top-level runs run on the coverage models of coverage-ci, so CI builds and
# runs them once for both, and ci-test runs the rest of make test on the usual
# models. A test added to make test lands in ci-test unless coverage-ci runs it.
CI_TEST := $(filter-out test-top $(COV_UNIT_CI) $(COV_TOP_CI),$(UNIT_TESTS) $(TOP_TESTS)) \
  $(filter-out $(COV_TOP_CI),$(addprefix top-run-reduced-,$(TOP_REDUCED_TESTS)) \
  $(addprefix top-run-full-,$(TOP_FULL_TESTS)))
CI_TARGETS += coverage-ci ci-test formal-ci

.PHONY: ci-test ci-cov-top
ci-test: $(CI_TEST)
	@echo "ci-test passed: $(CI_TEST)"

# The top-level coverage model is the longest build of coverage-ci, so make ci
# builds it first, in a sub-make of its own. coverage-ci then waits for it, so
# that two sub-makes never build the same model.
ci-cov-top:
	$(COV_MAKE) $(COV_CI_VARS) $(COV_CI_BUILD)/top-reduced/Vlkb_tb_top

# Under make ci the coverage run also takes every seed of the datapath tests,
# because it stands in for test-datapath-reduced
ifneq ($(filter ci,$(MAKECMDGOALS)),)
coverage-ci-run: | ci-cov-top
COV_CI_VARS := BUILD=$(COV_CI_BUILD)
endif

# What CI runs. The targets run side by side under make -j, and the longest
# chains come first: the two syntheses of the detection sample, the proofs,
# then the full-size, campaign and coverage models.
CI_SYNTH := $(filter %/1_2_yosys.v,$(CI_FIRST))

.PHONY: ci
ci: $(CI_SYNTH) formal-ci $(filter-out $(CI_SYNTH),$(CI_FIRST)) ci-cov-top $(CI_TARGETS)
	@echo "ci: $(CI_TARGETS) passed"
