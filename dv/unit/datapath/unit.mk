# Datapath unit testbench (lkb_mmarray, lkb_fadd, lkb_resid)

DP_DIR   := dv/unit/datapath
DP_BUILD := $(BUILD)/datapath

DP_RTL = $(RTL_DIR)/lkb_fifo.v $(sort $(wildcard $(RTL_DIR)/lkb_mm*.v $(RTL_DIR)/lkb_fadd*.v \
	$(RTL_DIR)/lkb_res*.v))

DP_CHECKERS = $(wildcard \
	$(RTL_DIR)/checkers/lkb_fifo_chk.sv \
	$(RTL_DIR)/checkers/lkb_mmarray_chk.sv \
	$(RTL_DIR)/checkers/lkb_mmsched_chk.sv \
	$(RTL_DIR)/checkers/lkb_fadd_chk.sv \
	$(RTL_DIR)/checkers/lkb_resid_chk.sv)

DP_TB := \
	$(DP_DIR)/lkb_dp_pkg.sv \
	$(DP_DIR)/lkb_dp_mem.sv \
	$(DP_DIR)/lkb_dp_tb.sv \
	$(DP_DIR)/lkb_dp_exit.c

DP_DEPS = $(DP_RTL) $(DP_CHECKERS) $(DP_TB) $(DP_DIR)/lkb_dp_faults.svh $(RTL_DIR)/lkb_defs.vh

DP_VFLAGS = --binary --timing --assert -Wno-fatal \
	--x-assign unique --x-initial unique \
	-I$(RTL_DIR) -I$(DP_DIR) --top-module lkb_dp_tb \
	--output-split 20000 --output-split-cfuncs 2000 -j $(JOBS)

DP_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+7

DP_TESTS := model mm mmlong mmfew prod inflight vec cycles qloop flush \
	fault_csa fault_pp fault_qadd fault_link fault_fadd fault_ring \
	fault_prodnt fault_tag fault_len

# Known failures, listed in doc/verification.rst: they run and are reported, and
# do not fail the target. Any other failure does.
DP_KNOWN_FAIL_reduced :=
DP_KNOWN_FAIL_full :=

# The reduced build (4 PEs, 16 words) runs every test; the full build adds
# the sizes and cycle budgets that only 32 PEs and 128 words can show
DP_DEFINES_reduced := +define+LKB_NUM_PE=4 +define+LKB_MAX_WORDS=16
DP_DEFINES_full :=

$(DP_BUILD)/%/tb: $(DP_DEPS)
	@mkdir -p $(DP_BUILD)/$*
	$(VERILATOR) $(DP_VFLAGS) $(DP_DEFINES_$*) -Mdir $(DP_BUILD)/$*/obj -o ../tb \
		$(DP_DIR)/lkb_dp_pkg.sv $(DP_RTL) $(DP_CHECKERS) $(DP_DIR)/lkb_dp_mem.sv \
		$(DP_DIR)/lkb_dp_tb.sv $(DP_DIR)/lkb_dp_exit.c > $(DP_BUILD)/$*/build.log 2>&1 \
		|| (tail -40 $(DP_BUILD)/$*/build.log; exit 1)

DP_SEEDS_reduced := 1 2 3
DP_SEEDS_full := 1

.PHONY: test-datapath test-datapath-reduced test-datapath-full
test-datapath: test-datapath-reduced test-datapath-full

UNIT_TESTS += test-datapath-reduced test-datapath-full

test-datapath-reduced test-datapath-full: test-datapath-%: $(DP_BUILD)/%/tb
	@fails=0; known=0; runs=0; \
	for seed in $(DP_SEEDS_$*); do \
		for t in $(DP_TESTS); do \
			log=$(DP_BUILD)/$*/$$t.$$seed.log; \
			$(DP_BUILD)/$*/tb +test=$$t +seed=$$seed $(DP_RUNFLAGS) > $$log 2>&1; \
			rc=$$?; \
			last=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
			runs=$$((runs + 1)); \
			if [ $$rc -eq 0 ] && echo "$$last" | grep -Eq '^[0-9]+ passed, 0 failed$$'; then \
				note=""; \
			elif echo " $(DP_KNOWN_FAIL_$*) " | grep -q " $$t "; then \
				known=$$((known + 1)); note="  (known issue)"; \
			else \
				fails=$$((fails + 1)); note="  FAILED"; \
			fi; \
			printf '%-8s %-13s seed %s  %s%s\n' $* $$t $$seed "$${last:-no result line}" "$$note"; \
		done; \
	done; \
	echo "datapath $*: $$((runs - fails - known)) passed, $$fails failed, $$known known issues"; \
	test $$fails -eq 0
