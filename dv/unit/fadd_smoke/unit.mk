# lkb_fadd smoke test

UNIT_TESTS += test-fadd-smoke

FADD_SMOKE_DIR := dv/unit/fadd_smoke
FADD_SMOKE_BUILD := $(BUILD)/fadd_smoke
FADD_SMOKE_SEEDS ?= 1 2
FADD_SMOKE_SRC := $(RTL_DIR)/lkb_fadd.v $(RTL_DIR)/lkb_fadd_core.v $(RTL_DIR)/lkb_fadd_decode.v $(RTL_DIR)/lkb_fadd_out.v \
	$(RTL_DIR)/lkb_fadd_read.v $(RTL_DIR)/lkb_fadd_lane.v $(RTL_DIR)/lkb_fadd_flags.v $(RTL_DIR)/lkb_fadd_pend.v \
	$(RTL_DIR)/lkb_fadd_ninv.v $(RTL_DIR)/lkb_fadd_guard.v $(RTL_DIR)/lkb_res_add.v \
	$(RTL_DIR)/lkb_resid.v $(RTL_DIR)/lkb_res_check.v $(RTL_DIR)/lkb_res_secded_enc.v \
	$(RTL_DIR)/lkb_res_secded_dec.v $(RTL_DIR)/lkb_res_stream.v $(RTL_DIR)/lkb_res_tags.v \
	$(RTL_DIR)/lkb_res_vec.v $(RTL_DIR)/checkers/lkb_resid_chk.sv \
	$(RTL_DIR)/checkers/lkb_fadd_chk.sv $(RTL_DIR)/checkers/lkb_fadd_hold_chk.sv \
	$(FADD_SMOKE_DIR)/lkb_fadd_smoke_tb.sv

.PHONY: test-fadd-smoke

$(FADD_SMOKE_BUILD)/Vfadd_smoke: $(FADD_SMOKE_SRC) $(RTL_DIR)/lkb_defs.vh
	@mkdir -p $(FADD_SMOKE_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique -O2 -I$(RTL_DIR) \
		--top-module lkb_fadd_smoke_tb --Mdir $(FADD_SMOKE_BUILD)/obj -o ../Vfadd_smoke \
		$(FADD_SMOKE_SRC) > $(FADD_SMOKE_BUILD)/build.log 2>&1 \
		|| (tail -40 $(FADD_SMOKE_BUILD)/build.log; exit 1)

test-fadd-smoke: $(FADD_SMOKE_BUILD)/Vfadd_smoke
	@for seed in $(FADD_SMOKE_SEEDS); do \
		$(FADD_SMOKE_BUILD)/Vfadd_smoke +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
			> $(FADD_SMOKE_BUILD)/seed$$seed.log 2>&1; rc=$$?; \
		tail -1 $(FADD_SMOKE_BUILD)/seed$$seed.log; \
		if [ $$rc -ne 0 ] || ! tail -1 $(FADD_SMOKE_BUILD)/seed$$seed.log | grep -Eq '^[0-9]+ passed, 0 failed$$'; then \
			echo "test-fadd-smoke: seed $$seed failed, see $(FADD_SMOKE_BUILD)/seed$$seed.log"; exit 1; fi; \
	done
