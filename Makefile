# Lakebed-PKA build and test entry points

SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

export TMPDIR ?= /tmp

RTL_DIR := rtl
BUILDS := full reduced formal

UNIT_TESTS :=
TOP_TESTS :=

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/top.mk
-include syn/syn.mk
-include scripts/mutants.mk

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

# What CI runs
.PHONY: ci
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) test
	$(MAKE) mutants
