# lkb_seq unit test against a behavioural datapath model

UNIT_TESTS += test-seq

SEQ_TB_DIR := dv/unit/seq
SEQ_BUILD := $(BUILD)/seq
SEQ_SEEDS ?= 7 11
SEQ_SRC := $(RTL_DIR)/lkb_seq.v $(RTL_DIR)/lkb_seq_ucode.v $(RTL_DIR)/lkb_seq_desc.v \
	$(RTL_DIR)/lkb_seq_len.v $(RTL_DIR)/lkb_seq_hold.v $(RTL_DIR)/lkb_seq_exp.v \
	$(RTL_DIR)/lkb_seq_win.v $(RTL_DIR)/lkb_seq_twin.v $(RTL_DIR)/lkb_seq_mirror.v $(RTL_DIR)/lkb_seq_step.v \
	$(RTL_DIR)/lkb_secded_enc.v $(RTL_DIR)/lkb_secded_dec.v $(RTL_DIR)/checkers/lkb_seq_chk.sv \
	$(SEQ_TB_DIR)/tb_seq.sv

.PHONY: test-seq

$(SEQ_BUILD)/tb_seq: $(SEQ_SRC) $(SEQ_TB_DIR)/seq_cases.svh $(RTL_DIR)/lkb_defs.vh
	@mkdir -p $(SEQ_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal $(VL_JOBS) --x-assign unique --x-initial unique \
		-I$(RTL_DIR) -I$(SEQ_TB_DIR) -DLKB_MAX_WORDS=32 --top-module tb_seq \
		--Mdir $(SEQ_BUILD)/obj -o ../tb_seq $(SEQ_SRC) > $(SEQ_BUILD)/build.log 2>&1 \
		|| (tail -40 $(SEQ_BUILD)/build.log; exit 1)

test-seq: $(SEQ_BUILD)/tb_seq
	@for seed in $(SEQ_SEEDS); do \
		log=$(SEQ_BUILD)/seed$$seed.log; \
		$(SEQ_BUILD)/tb_seq +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; rc=$$?; \
		last=$$(grep -E "^[0-9]+ passed, [0-9]+ failed$$" $$log | tail -1); echo "test-seq seed $$seed: $$last"; \
		grep -E "^[0-9]+ known issues$$" $$log | sed "s/^/test-seq seed $$seed: /"; \
		if [ $$rc -ne 0 ] || ! echo "$$last" | grep -Eq '^[0-9]+ passed, 0 failed$$'; then \
			echo "test-seq: seed $$seed failed, see $$log"; exit 1; fi; \
	done
