# Datapath unit testbench (lkb_mmarray, lkb_fadd, lkb_resid)

DP_DIR   := dv/unit/datapath
DP_BUILD := build/datapath

DP_RTL := rtl/lkb_fifo.v $(sort $(wildcard rtl/lkb_mm*.v rtl/lkb_fadd*.v rtl/lkb_res*.v))

DP_CHECKERS := $(wildcard \
	rtl/checkers/lkb_fifo_chk.sv \
	rtl/checkers/lkb_mmarray_chk.sv \
	rtl/checkers/lkb_fadd_chk.sv \
	rtl/checkers/lkb_resid_chk.sv)

DP_TB := \
	$(DP_DIR)/lkb_dp_pkg.sv \
	$(DP_DIR)/lkb_dp_mem.sv \
	$(DP_DIR)/lkb_dp_tb.sv \
	$(DP_DIR)/lkb_dp_exit.c

DP_DEPS := $(DP_RTL) $(DP_CHECKERS) $(DP_TB) $(DP_DIR)/lkb_dp_faults.svh rtl/lkb_defs.vh

DP_VFLAGS := --binary --timing --assert -Wno-fatal \
	--x-assign unique --x-initial unique \
	-Irtl -I$(DP_DIR) --top-module lkb_dp_tb \
	--output-split 20000 --output-split-cfuncs 2000 -j 0

DP_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+7

DP_TESTS := model mm mmlong mmfew prod inflight vec cycles qloop flush \
	fault_csa fault_pp fault_qadd fault_link fault_fadd fault_ring \
	fault_prodnt fault_tag

# The reduced build (4 PEs, 16 words) runs every test; the full build adds
# the sizes and cycle budgets that only 32 PEs and 128 words can show
DP_DEFINES_reduced := +define+LKB_NUM_PE=4 +define+LKB_MAX_WORDS=16
DP_DEFINES_full :=

$(DP_BUILD)/%/tb: $(DP_DEPS)
	@mkdir -p $(DP_BUILD)/$*
	verilator $(DP_VFLAGS) $(DP_DEFINES_$*) -Mdir $(DP_BUILD)/$*/obj -o ../tb \
		$(DP_DIR)/lkb_dp_pkg.sv $(DP_RTL) $(DP_CHECKERS) $(DP_DIR)/lkb_dp_mem.sv \
		$(DP_DIR)/lkb_dp_tb.sv $(DP_DIR)/lkb_dp_exit.c > $(DP_BUILD)/$*/build.log 2>&1 \
		|| (tail -40 $(DP_BUILD)/$*/build.log; exit 1)

# Every test runs even after a failure; the target fails if any did
DP_SEEDS_reduced := 1 2 3
DP_SEEDS_full := 1

.PHONY: test-datapath test-datapath-reduced test-datapath-full
test-datapath: test-datapath-reduced test-datapath-full

test-datapath-reduced test-datapath-full: test-datapath-%: $(DP_BUILD)/%/tb
	@fails=0; runs=0; \
	for seed in $(DP_SEEDS_$*); do \
		for t in $(DP_TESTS); do \
			log=$(DP_BUILD)/$*/$$t.$$seed.log; \
			$(DP_BUILD)/$*/tb +test=$$t +seed=$$seed $(DP_RUNFLAGS) > $$log 2>&1; \
			rc=$$?; \
			last=$$(tail -1 $$log); \
			printf '%-8s %-13s seed %s  %s\n' $* $$t $$seed "$$last"; \
			runs=$$((runs + 1)); \
			if [ $$rc -ne 0 ] || ! echo "$$last" | grep -Eq '^[0-9]+ passed, 0 failed$$'; then \
				fails=$$((fails + 1)); \
			fi; \
		done; \
	done; \
	echo "datapath $*: $$fails of $$runs runs failed"; \
	test $$fails -eq 0
