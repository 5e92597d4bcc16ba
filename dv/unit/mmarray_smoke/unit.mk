# lkb_mmarray smoke test: MM, PROD and PRODNT results, pass schedule and fault probes

MMARRAY_SMOKE_SRC := dv/unit/mmarray_smoke/lkb_mmarray_smoke_tb.sv \
	$(sort $(wildcard $(RTL_DIR)/lkb_mm*.v)) $(RTL_DIR)/checkers/lkb_mmarray_chk.sv \
	$(RTL_DIR)/checkers/lkb_mmsched_chk.sv

# Build sizes as NUM_PE MAX_WORDS
MMARRAY_SMOKE_SIZE_reduced := 4 16
MMARRAY_SMOKE_SIZE_formal := 2 2
MMARRAY_SMOKE_SIZE_full := 32 128

UNIT_TESTS += mmarray_smoke

.PHONY: mmarray_smoke mmarray_smoke_full
mmarray_smoke: mmarray_smoke-reduced mmarray_smoke-formal

# The full build takes about a quarter of an hour to compile, so CI leaves it out
mmarray_smoke_full: mmarray_smoke-full

.PRECIOUS: $(BUILD)/mmarray_smoke_%/smoke
$(BUILD)/mmarray_smoke_%/smoke: $(MMARRAY_SMOKE_SRC) $(RTL_DIR)/lkb_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique $(VL_JOBS) \
		-I$(RTL_DIR) -Mdir $(@D) --top-module lkb_mmarray_smoke_tb \
		+define+SMOKE_NUM_PE=$(word 1,$(MMARRAY_SMOKE_SIZE_$*)) \
		+define+SMOKE_MAX_WORDS=$(word 2,$(MMARRAY_SMOKE_SIZE_$*)) \
		$(MMARRAY_SMOKE_SRC) -o smoke > $(@D)/build.log 2>&1 || \
		(tail -20 $(@D)/build.log; exit 1)

mmarray_smoke-%: $(BUILD)/mmarray_smoke_%/smoke
	@$< +verilator+rand+reset+2 > $(<D)/run.log 2>&1; rc=$$?; \
	last=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(<D)/run.log | tail -1); \
	echo "mmarray_smoke $*: $${last:-no result line}"; \
	[ $$rc -eq 0 ] && echo "$$last" | grep -Eq '^[0-9]+ passed, 0 failed$$'
