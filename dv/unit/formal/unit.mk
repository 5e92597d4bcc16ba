# SymbiYosys proofs of lkb_regs, lkb_seq and the datapath checkers, and their properties as SVA in Verilator

FORMAL_DIR := dv/formal
FORMAL_BUILD := $(abspath $(BUILD))/formal
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 3600
SBY ?= sby

# sby keeps a job slot for every task that fails and hangs once none is left, so each
# task runs in an sby call of its own, FORMAL_JOBS of them at a time. A task that
# outlives FORMAL_TIMEOUT seconds leaves no result, which the summary counts as a
# failure. Arguments: the .sby file and its tasks.
formal_each = printf '%s\n' $(2) | xargs -P $(FORMAL_JOBS) -I{} sh -c \
	'timeout $(FORMAL_TIMEOUT) $(SBY) -f -j 1 -d $(FORMAL_BUILD)/$(basename $(1))_{} $(1) {} \
	> $(FORMAL_BUILD)/$(basename $(1))_{}.log 2>&1'

.PHONY: formal formal-ci formal-regs formal-seq formal-checkers formal-eqv formal-sva

# sby exits non-zero on any failed task, so the summary gives the verdict
formal: formal-regs formal-seq formal-checkers formal-eqv formal-sva
	python3 $(FORMAL_DIR)/summary.py $(FORMAL_BUILD) $(FORMAL_DIR)/regs.sby $(FORMAL_DIR)/seq.sby \
		$(FORMAL_DIR)/checkers.sby $(FORMAL_DIR)/seq_eqv.sby

# The proofs that finish in a few minutes: the release gating of lkb_seq and the
# checker lemmas of the trees, of lkb_resid and of the PE's residues. Reachability,
# lkb_regs, the PE's pass check and digit folding and the mutant equivalence stay in
# formal.
FORMAL_CI_SEQ := open_verified open_no_fail open_count fail_status fail_cleared ok_opened
FORMAL_CI_CHECKERS := layer_quiet_65 layer_exact_65 layer_exact_65_last layer_quiet_38 layer_exact_38 \
	layer_quiet_35 layer_exact_35 acc_quiet acc_parity delay_quiet qadd_agree res_add res_fold res_sums \
	res_settle res_decide pe_res_in pe_res_in_sum pe_res_out_shape pe_res_delta pe_res_fix_n \
	pe_res_fix_acc_shape pe_res_fix_last_shape pe_res_fix_total_shape pe_res_fix_flag pe_res_layer
FORMAL_COMMA := ,
FORMAL_SPACE := $(subst x, ,x)

formal-ci:
	@mkdir -p $(FORMAL_BUILD)
	-cd $(FORMAL_DIR) && $(call formal_each,seq.sby,$(FORMAL_CI_SEQ))
	-cd $(FORMAL_DIR) && $(call formal_each,checkers.sby,$(FORMAL_CI_CHECKERS))
	python3 $(FORMAL_DIR)/summary.py $(FORMAL_BUILD) \
		$(FORMAL_DIR)/seq.sby:$(subst $(FORMAL_SPACE),$(FORMAL_COMMA),$(FORMAL_CI_SEQ)) \
		$(FORMAL_DIR)/checkers.sby:$(subst $(FORMAL_SPACE),$(FORMAL_COMMA),$(FORMAL_CI_CHECKERS))

formal-regs:
	@mkdir -p $(FORMAL_BUILD)
	-cd $(FORMAL_DIR) && $(call formal_each,regs.sby,$$($(SBY) --dumptasks regs.sby))

formal-seq:
	@mkdir -p $(FORMAL_BUILD)
	-cd $(FORMAL_DIR) && $(call formal_each,seq.sby,$$($(SBY) --dumptasks seq.sby))

formal-checkers:
	@mkdir -p $(FORMAL_BUILD)
	-cd $(FORMAL_DIR) && $(call formal_each,checkers.sby,$$($(SBY) --dumptasks checkers.sby))

# Mutant row 29 against the product, from reset. mutants.py writes the mutant
# and a control copy whose step 83 names TMP0 under the build folder, and the
# control must fail.
EQV_BUILD := $(FORMAL_BUILD)/seq_eqv_files
EQV_CONTROL := 7'd83: word = {PRODNT, XS, HS, MDNP, MDN, TMP0, LTWO, LSC, LSC, KZERO, NEXT, 1'b0, J0};

formal-eqv:
	@rm -rf $(EQV_BUILD) && mkdir -p $(EQV_BUILD)
	cp -r $(RTL_DIR) $(EQV_BUILD)/rtl
	python3 scripts/mutants.py copy --ids 29 --out $(EQV_BUILD)/mutant > /dev/null
	python3 scripts/mutants.py copy --ids 29 --out $(EQV_BUILD)/control --new "$(EQV_CONTROL)" > /dev/null
	cp $(FORMAL_DIR)/seq_eqv.sby $(FORMAL_DIR)/lkb_seq_step_eqv.sv $(EQV_BUILD)/
	-cd $(EQV_BUILD) && $(call formal_each,seq_eqv.sby,$$($(SBY) --dumptasks seq_eqv.sby))

# The unit testbenches with the property modules bound in
FORMAL_REGS_SRC := $(RTL_DIR)/lkb_regs.v $(RTL_DIR)/lkb_axil_slave.v $(RTL_DIR)/lkb_axi_window.v \
	$(RTL_DIR)/lkb_fifo.v dv/unit/regs/regs_if.sv dv/unit/regs/regs_tb_pkg.sv dv/unit/regs/tb_regs.sv \
	$(FORMAL_DIR)/lkb_regs_props.sv
FORMAL_SEQ_SRC := $(RTL_DIR)/lkb_seq.v $(RTL_DIR)/lkb_seq_ucode.v $(RTL_DIR)/lkb_seq_desc.v \
	$(RTL_DIR)/lkb_seq_len.v $(RTL_DIR)/lkb_seq_hold.v $(RTL_DIR)/lkb_seq_exp.v \
	$(RTL_DIR)/lkb_seq_win.v $(RTL_DIR)/lkb_seq_twin.v $(RTL_DIR)/lkb_seq_mirror.v $(RTL_DIR)/lkb_seq_step.v \
	$(RTL_DIR)/lkb_secded_enc.v $(RTL_DIR)/lkb_secded_dec.v dv/unit/seq/tb_seq.sv \
	$(RTL_DIR)/checkers/lkb_formal_mirror_chk.sv

formal-sva:
	@mkdir -p $(FORMAL_BUILD)/sva_regs $(FORMAL_BUILD)/sva_seq
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
		--x-assign unique --x-initial unique -I$(RTL_DIR) -Idv/unit/regs --top-module tb_regs \
		--Mdir $(FORMAL_BUILD)/sva_regs/obj -o ../tb_regs $(FORMAL_REGS_SRC) \
		> $(FORMAL_BUILD)/sva_regs/build.log 2>&1 || (tail -40 $(FORMAL_BUILD)/sva_regs/build.log; exit 1)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
		--x-assign unique --x-initial unique -I$(RTL_DIR) -Idv/unit/seq -DLKB_MAX_WORDS=32 \
		--top-module tb_seq --Mdir $(FORMAL_BUILD)/sva_seq/obj -o ../tb_seq $(FORMAL_SEQ_SRC) \
		> $(FORMAL_BUILD)/sva_seq/build.log 2>&1 || (tail -40 $(FORMAL_BUILD)/sva_seq/build.log; exit 1)
	@for unit in regs seq; do \
		log=$(FORMAL_BUILD)/sva_$$unit/run.log; \
		$(FORMAL_BUILD)/sva_$$unit/tb_$$unit +verilator+rand+reset+2 +verilator+seed+1 +seed=1 > $$log 2>&1; rc=$$?; \
		last=$$(grep -E "^[0-9]+ passed, [0-9]+ failed$$" $$log | tail -1); \
		echo "formal-sva $$unit: $$last"; \
		if [ $$rc -ne 0 ] || ! echo "$$last" | grep -Eq '^[0-9]+ passed, 0 failed$$'; then \
			echo "formal-sva: $$unit failed, see $$log"; exit 1; fi; \
	done
