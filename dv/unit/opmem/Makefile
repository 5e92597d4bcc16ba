# Operand memory unit tests

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/opmem
SIM := $(BUILD)/obj/lkb_opmem_tb
SEED ?= 1
TESTS := secded random ecc sweep clear host reset collision wres

RTL_DIR ?= $(ROOT)/rtl
RTL := $(addprefix $(RTL_DIR)/,lkb_opmem.v lkb_bank.v lkb_sweep.v lkb_secded_enc.v \
       lkb_secded_dec.v lkb_res_add.v lkb_ram_2048x39.v models/fakeram7_2048x39.v checkers/lkb_opmem_chk.sv)
TB := $(addprefix $(ROOT)/dv/unit/opmem/,lkb_opmem_tb_pkg.sv lkb_opmem_if.sv lkb_opmem_tb.sv \
      lkb_opmem_exit.c)

.PHONY: all build test lint elab clean

all: test

$(SIM): $(RTL) $(TB)
	mkdir -p $(BUILD)
	verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	  -I$(RTL_DIR) --top-module lkb_opmem_tb -Mdir $(BUILD)/obj -o lkb_opmem_tb \
	  -j 4 -CFLAGS -O1 $(RTL) $(TB) > $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

build: $(BUILD)/.dir $(SIM)

$(BUILD)/.dir:
	mkdir -p $(BUILD) && touch $@

# Every test runs on its own, and a test that prints no result line fails
test: build
	@passed=0; failed=0; \
	for test in $(TESTS); do \
	  $(SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED) +test=$$test > $(BUILD)/$$test.log 2>&1; \
	  status=$$?; \
	  result=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/$$test.log | tail -1); \
	  if [ $$status -eq 0 ] && [ -n "$$result" ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	  echo "$$test: $${result:-no result line} (exit $$status)"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

RTL_SYN := $(filter-out %/models/fakeram7_2048x39.v %.sv,$(RTL))

lint:
	verilator --lint-only -Wall -I$(RTL_DIR) --top-module lkb_opmem $(RTL)
	slang -I$(RTL_DIR) --top lkb_opmem $(RTL)

# The macro is read as a black box from its Liberty view
elab: $(BUILD)/.dir
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab.log -p "read_liberty -lib \
	  $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib; \
	  read_slang -I$(RTL_DIR) $(RTL_SYN); hierarchy -top lkb_opmem; proc; check -assert"

clean:
	rm -rf $(BUILD)/obj $(BUILD)/*.log
