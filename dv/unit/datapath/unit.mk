# Datapath unit testbench (lkb_mmarray, lkb_fadd, lkb_resid)

DP_DIR   := dv/unit/datapath
DP_BUILD := $(BUILD)/datapath

DP_RTL = $(RTL_DIR)/lkb_fifo.v $(RTL_DIR)/lkb_fmgr.v $(RTL_DIR)/lkb_elog.v \
	$(sort $(wildcard $(RTL_DIR)/lkb_mm*.v $(RTL_DIR)/lkb_fadd*.v $(RTL_DIR)/lkb_res*.v))

DP_CHECKERS = $(wildcard \
	$(RTL_DIR)/checkers/lkb_fifo_chk.sv \
	$(RTL_DIR)/checkers/lkb_fmgr_chk.sv \
	$(RTL_DIR)/checkers/lkb_mmarray_chk.sv \
	$(RTL_DIR)/checkers/lkb_mmsched_chk.sv \
	$(RTL_DIR)/checkers/lkb_fadd_chk.sv \
	$(RTL_DIR)/checkers/lkb_fadd_hold_chk.sv \
	$(RTL_DIR)/checkers/lkb_resid_chk.sv)

DP_TB := \
	$(DP_DIR)/lkb_dp_pkg.sv \
	$(DP_DIR)/lkb_dp_mem.sv \
	$(DP_DIR)/lkb_dp_tb.sv \
	$(DP_DIR)/lkb_dp_exit.c

DP_DEPS = $(DP_RTL) $(DP_CHECKERS) $(DP_TB) $(DP_DIR)/lkb_dp_faults.svh \
	$(DP_DIR)/lkb_dp_chainretry.svh $(RTL_DIR)/lkb_defs.vh

DP_VFLAGS = --binary --timing --assert -Wno-fatal \
	--x-assign unique --x-initial unique \
	-I$(RTL_DIR) -I$(DP_DIR) --top-module lkb_dp_tb \
	--output-split 20000 --output-split-cfuncs 2000 $(VL_JOBS)

DP_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+7

DP_TESTS := model mm mmlong mmfew prod inflight vec cycles qloop flush chainretry chainsrc \
	fault_csa fault_pp fault_qadd fault_link fault_fadd fault_ring \
	fault_prodnt fault_tag fault_tagfix fault_len

# Known failures, listed in doc/verification.rst: they run and are reported, and
# do not fail the target. Any other failure does.
DP_KNOWN_FAIL_reduced :=
DP_KNOWN_FAIL_full :=

# The reduced build (4 PEs, 16 words) runs every test; the full build adds
# the sizes and cycle budgets that only 32 PEs and 128 words can show
DP_DEFINES_reduced := +define+LKB_NUM_PE=4 +define+LKB_MAX_WORDS=16
DP_DEFINES_full :=

# The testbench reaches inside the PEs, so the full build keeps a flat copy of
# the PE for each of the 32 instances and cannot use the PE library of the
# top-level model. It is the longest build, so it compiles on JOBS cores of its
# own rather than from make's job slots, and at -O1, which takes about two
# thirds of the compile time of Verilator's -Os.
DP_CFLAGS_full := -CFLAGS -O1 --build-jobs $(JOBS)

.PRECIOUS: $(DP_BUILD)/%/tb
$(DP_BUILD)/%/tb: $(DP_DEPS)
	@mkdir -p $(DP_BUILD)/$*
	$(VERILATOR) $(DP_VFLAGS) $(DP_DEFINES_$*) $(DP_CFLAGS_$*) -Mdir $(DP_BUILD)/$*/obj -o ../tb \
		$(DP_DIR)/lkb_dp_pkg.sv $(DP_RTL) $(DP_CHECKERS) $(DP_DIR)/lkb_dp_mem.sv \
		$(DP_DIR)/lkb_dp_tb.sv $(DP_DIR)/lkb_dp_exit.c > $(DP_BUILD)/$*/build.log 2>&1 \
		|| (tail -40 $(DP_BUILD)/$*/build.log; exit 1)

DP_SEEDS_reduced := 1 2 3
DP_SEEDS_full := 1

# One make target per build, test and seed, so that the runs share the cores.
# Each run writes its verdict (pass, known or fail) next to its log and never
# fails on its own. The test target then counts the verdicts, and any failure
# that is not a known issue fails it. A mutant run sets STOP_AT_FAIL, so that
# a failing run fails its target and no further run starts.
DP_RUNS = $(foreach seed,$(DP_SEEDS_$(1)),$(foreach t,$(DP_TESTS),dp-run-$(1)-$(t)-$(seed)))

# $(1) build, $(2) test, $(3) seed
define dp_run
	@log=$(DP_BUILD)/$(1)/$(2).$(3).log; rm -f $$log.verdict; \
	$(DP_BUILD)/$(1)/tb +test=$(2) +seed=$(3) $(DP_RUNFLAGS) > $$log 2>&1; \
	rc=$$?; \
	last=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	if [ $$rc -eq 0 ] && echo "$$last" | grep -Eq '^[0-9]+ passed, 0 failed$$'; then \
		verdict=pass; note=""; \
	elif echo " $(DP_KNOWN_FAIL_$(1)) " | grep -q " $(2) "; then \
		verdict=known; note="  (known issue)"; \
	else \
		verdict=fail; note="  FAILED"; \
	fi; \
	printf '%-8s %-13s seed %s  %s%s\n' $(1) $(2) $(3) "$${last:-no result line}" "$$note"; \
	echo $$verdict > $$log.verdict$(if $(STOP_AT_FAIL),; [ $$verdict != fail ])
endef

dp-run-reduced-%: $(DP_BUILD)/reduced/tb
	$(call dp_run,reduced,$(word 1,$(subst -, ,$*)),$(word 2,$(subst -, ,$*)))

dp-run-full-%: $(DP_BUILD)/full/tb
	$(call dp_run,full,$(word 1,$(subst -, ,$*)),$(word 2,$(subst -, ,$*)))

# $(1) build
define dp_summary
	@fails=0; known=0; runs=0; \
	for seed in $(DP_SEEDS_$(1)); do \
		for t in $(DP_TESTS); do \
			verdict=$$(cat $(DP_BUILD)/$(1)/$$t.$$seed.log.verdict 2>/dev/null); \
			runs=$$((runs + 1)); \
			case "$$verdict" in \
				pass) ;; \
				known) known=$$((known + 1)) ;; \
				*) fails=$$((fails + 1)) ;; \
			esac; \
		done; \
	done; \
	echo "datapath $(1): $$((runs - fails - known)) passed, $$fails failed, $$known known issues"; \
	test $$fails -eq 0
endef

.PHONY: test-datapath test-datapath-reduced test-datapath-full
test-datapath: test-datapath-reduced test-datapath-full

# The full build runs outside CI, because its flat model has code of its own
# for each of the 32 PEs (118 MB of C++, about 20 minutes of processor time
# from an empty cache). doc/verification.rst gives its last result.
UNIT_TESTS += test-datapath-reduced

test-datapath-reduced: $(call DP_RUNS,reduced)
	$(call dp_summary,reduced)

test-datapath-full: $(call DP_RUNS,full)
	$(call dp_summary,full)
