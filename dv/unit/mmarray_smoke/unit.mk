# lkb_mmarray smoke test: MM, PROD and PRODNT results, pass schedule and fault probes

MMARRAY_SMOKE_SRC := dv/unit/mmarray_smoke/lkb_mmarray_smoke_tb.sv \
	$(sort $(wildcard rtl/lkb_mm*.v)) rtl/checkers/lkb_mmarray_chk.sv rtl/checkers/lkb_mmsched_chk.sv

# Build sizes as NUM_PE MAX_WORDS
MMARRAY_SMOKE_SIZE_reduced := 4 16
MMARRAY_SMOKE_SIZE_formal := 2 2
MMARRAY_SMOKE_SIZE_full := 32 128

UNIT_TESTS += mmarray_smoke

.PHONY: mmarray_smoke mmarray_smoke_full
mmarray_smoke: mmarray_smoke-reduced mmarray_smoke-formal

# The full build takes about a quarter of an hour to compile, so CI leaves it out
mmarray_smoke_full: mmarray_smoke-full

mmarray_smoke-%:
	@mkdir -p $(BUILD)/mmarray_smoke_$*
	$(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
		--build-jobs $(JOBS) \
		-I$(RTL_DIR) -Mdir $(BUILD)/mmarray_smoke_$* --top-module lkb_mmarray_smoke_tb \
		+define+SMOKE_NUM_PE=$(word 1,$(MMARRAY_SMOKE_SIZE_$*)) \
		+define+SMOKE_MAX_WORDS=$(word 2,$(MMARRAY_SMOKE_SIZE_$*)) \
		$(MMARRAY_SMOKE_SRC) -o smoke > $(BUILD)/mmarray_smoke_$*/build.log 2>&1 || \
		(tail -20 $(BUILD)/mmarray_smoke_$*/build.log; exit 1)
	$(BUILD)/mmarray_smoke_$*/smoke +verilator+rand+reset+2 | tee $(BUILD)/mmarray_smoke_$*/run.log
	@tail -n 20 $(BUILD)/mmarray_smoke_$*/run.log | grep -q "^[0-9]* passed, 0 failed$$"
