# lkb_fmgr unit tests, full and two-PE builds

UNIT_TESTS += test-fmgr

FMGR_TB_DIR := dv/unit/fmgr
FMGR_BUILD := $(BUILD)/fmgr
FMGR_SRC := $(RTL_DIR)/lkb_fmgr.v $(RTL_DIR)/lkb_elog.v $(RTL_DIR)/checkers/lkb_fmgr_chk.sv \
	$(FMGR_TB_DIR)/lkb_fmgr_if.sv $(FMGR_TB_DIR)/lkb_fmgr_pkg.sv $(FMGR_TB_DIR)/lkb_fmgr_tb.sv
# build name, NUM_PE, seed
FMGR_CONFIGS := pe32:32:1 pe2:2:7

.PHONY: test-fmgr

$(FMGR_BUILD)/%/tb: $(FMGR_SRC) $(RTL_DIR)/lkb_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique -O2 \
		-I$(RTL_DIR) --top-module lkb_fmgr_tb \
		-GNUM_PE=$(word 2,$(subst :, ,$(filter $*:%,$(FMGR_CONFIGS)))) \
		-GSEED=$(word 3,$(subst :, ,$(filter $*:%,$(FMGR_CONFIGS)))) \
		--Mdir $(@D)/obj -o ../tb $(FMGR_SRC) > $(@D)/build.log 2>&1 \
		|| (tail -40 $(@D)/build.log; exit 1)

test-fmgr: $(foreach c,$(FMGR_CONFIGS),$(FMGR_BUILD)/$(word 1,$(subst :, ,$(c)))/tb)
	@for c in $(FMGR_CONFIGS); do \
		name=$${c%%:*}; seed=$${c##*:}; log=$(FMGR_BUILD)/$$name/run.log; \
		$(FMGR_BUILD)/$$name/tb +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; rc=$$?; \
		last=$$(grep -E "^[0-9]+ passed, [0-9]+ failed$$" $$log | tail -1); echo "test-fmgr $$name: $$last"; \
		if [ $$rc -ne 0 ] || ! echo "$$last" | grep -Eq '^[0-9]+ passed, 0 failed$$'; then \
			echo "test-fmgr: $$name failed, see $$log"; exit 1; fi; \
	done
