# lkb_regs unit test

UNIT_TESTS += test-regs

REGS_TB_DIR := dv/unit/regs
REGS_BUILD := $(BUILD)/regs
REGS_SEEDS ?= 1 2 3
REGS_RTL := $(RTL_DIR)/lkb_regs.v $(RTL_DIR)/lkb_axil_slave.v $(RTL_DIR)/lkb_axi_window.v \
	$(RTL_DIR)/lkb_fifo.v
REGS_CHK := $(RTL_DIR)/checkers/lkb_fifo_chk.sv $(RTL_DIR)/checkers/lkb_axil_chk.sv \
	$(RTL_DIR)/checkers/lkb_axi_chk.sv $(RTL_DIR)/checkers/lkb_regs_chk.sv
REGS_TB := $(REGS_TB_DIR)/regs_if.sv $(REGS_TB_DIR)/regs_tb_pkg.sv $(REGS_TB_DIR)/tb_regs.sv

.PHONY: test-regs

# Lint runs on the RTL in its own target, so lint and style warnings are off for the testbench build
$(REGS_BUILD)/Vtb_regs:  $(REGS_RTL) $(REGS_CHK) $(REGS_TB) $(REGS_TB_DIR)/regs_tests.svh rtl/lkb_defs.vh
	@mkdir -p $(REGS_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique -O2 \
		-I$(RTL_DIR) -I$(REGS_TB_DIR) --top-module tb_regs --Mdir $(REGS_BUILD)/obj \
		-o ../Vtb_regs $(REGS_RTL) $(REGS_CHK) $(REGS_TB) > $(REGS_BUILD)/build.log 2>&1 \
		|| (tail -40 $(REGS_BUILD)/build.log; exit 1)

test-regs: $(REGS_BUILD)/Vtb_regs
	@mkdir -p $(REGS_BUILD)
	$(CC) -std=c11 -Wall -Wextra -Werror -Isw $(REGS_TB_DIR)/header_check.c -o $(REGS_BUILD)/header_check
	$(REGS_BUILD)/header_check
	@for seed in $(REGS_SEEDS); do \
		$(REGS_BUILD)/Vtb_regs +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
			> $(REGS_BUILD)/seed$$seed.log 2>&1; rc=$$?; \
		tail -1 $(REGS_BUILD)/seed$$seed.log; \
		if [ $$rc -ne 0 ] || ! tail -1 $(REGS_BUILD)/seed$$seed.log | grep -Eq '^[0-9]+ passed, 0 failed$$'; then \
			echo "test-regs: seed $$seed failed, see $(REGS_BUILD)/seed$$seed.log"; exit 1; fi; \
	done
