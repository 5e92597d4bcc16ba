# lkb_resid smoke test

UNIT_TESTS += test-resid-smoke

RESID_SMOKE_DIR := dv/unit/resid_smoke
RESID_SMOKE_BUILD := $(BUILD)/resid_smoke
RESID_SMOKE_SEEDS ?= 1 2
RESID_SMOKE_SRC := $(RTL_DIR)/lkb_resid.v $(RTL_DIR)/lkb_res_add.v $(RTL_DIR)/lkb_res_check.v \
	$(RTL_DIR)/lkb_res_secded_enc.v $(RTL_DIR)/lkb_res_secded_dec.v $(RTL_DIR)/lkb_res_stream.v \
	$(RTL_DIR)/lkb_res_tags.v $(RTL_DIR)/lkb_res_vec.v $(RTL_DIR)/checkers/lkb_resid_chk.sv \
	$(RESID_SMOKE_DIR)/lkb_resid_smoke_tb.sv

.PHONY: test-resid-smoke

$(RESID_SMOKE_BUILD)/Vresid_smoke: $(RESID_SMOKE_SRC) $(RTL_DIR)/lkb_defs.vh
	@mkdir -p $(RESID_SMOKE_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique -O2 -I$(RTL_DIR) \
		--top-module lkb_resid_smoke_tb --Mdir $(RESID_SMOKE_BUILD)/obj -o ../Vresid_smoke \
		$(RESID_SMOKE_SRC) > $(RESID_SMOKE_BUILD)/build.log 2>&1 \
		|| (tail -40 $(RESID_SMOKE_BUILD)/build.log; exit 1)

test-resid-smoke: $(RESID_SMOKE_BUILD)/Vresid_smoke
	@for seed in $(RESID_SMOKE_SEEDS); do \
		$(RESID_SMOKE_BUILD)/Vresid_smoke +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
			> $(RESID_SMOKE_BUILD)/seed$$seed.log 2>&1; rc=$$?; \
		tail -1 $(RESID_SMOKE_BUILD)/seed$$seed.log; \
		if [ $$rc -ne 0 ] || ! tail -1 $(RESID_SMOKE_BUILD)/seed$$seed.log | grep -Eq '^[0-9]+ passed, 0 failed$$'; then \
			echo "test-resid-smoke: seed $$seed failed, see $(RESID_SMOKE_BUILD)/seed$$seed.log"; exit 1; fi; \
	done
