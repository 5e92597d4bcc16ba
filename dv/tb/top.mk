# Top-level testbench: builds in $(BUILD)/top-<build>/, one run per test

TOP_TB_SRC := dv/tb/lkb_tb_if.sv dv/tb/lkb_tb_pkg.sv dv/tb/lkb_tb_top.sv dv/tb/lkb_fault_inject.sv \
  dv/tb/lkb_bn_dpi.c
TOP_CHECKERS := $(sort $(wildcard $(RTL_DIR)/checkers/*.sv))
TOP_TB_DEPS := $(TOP_TB_SRC) $(wildcard dv/tb/*.svh) $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh $(RTL_DIR)/*.f \
  $(RTL_DIR)/checkers/*.sv $(RTL_DIR)/models/*.v)
TOP_VFLAGS := --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique -j $(JOBS) \
  -I$(RTL_DIR) -Idv/tb --top-module lkb_tb_top -LDFLAGS -lcrypto
TOP_RUN_FLAGS := +verilator+rand+reset+2 +verilator+quiet
TOP_SEED ?= 1

TOP_DEFS_reduced := +define+LKB_NUM_PE=4 +define+LKB_MAX_WORDS=16
TOP_DEFS_full :=

TOP_REDUCED_TESTS := model regs crt crt_blind lengths corners random queue zeroize reset irq window abort
TOP_FULL_TESTS := mul_target rsa1024 rsa2048
TOP_PERF_TESTS := rsa2048 rsa4096 rsa2048_retired rsa4096_retired mul_retired crt_full corners_full lengths
TOP_FAULT_TESTS := transient_precompute transient_exponent transient_verify transient_fix \
  transient_fadd transient_retry retire retire_second fixbus abort_lock abort_release r1_iter r2_exponent \
  r2_length r3_sweep r4_fadd r5_tag selects selects_crt reset_sweep fixbus_perm fixpass_pe len_flip \
  tagvalid_flip wrpath_flip vec_faults fadd_ctl mm_lenb

# Cycle watchdogs; a test still running at its limit fails
TOP_WATCHDOG_reduced := 4000000
TOP_WATCHDOG_full := 1500000
TOP_WATCHDOG_perf := 20000000

TOP_TESTS += test-top test-top-fault

.PHONY: test-top test-top-perf test-top-fault

test-top: $(addprefix top-run-reduced-,$(TOP_REDUCED_TESTS)) $(addprefix top-run-full-,$(TOP_FULL_TESTS))
	@echo "test-top: all top-level tests passed"

test-top-perf: $(addprefix top-run-perf-,$(TOP_PERF_TESTS))
	@echo "test-top-perf: all long top-level runs passed"

$(BUILD)/top-%/Vlkb_tb_top: $(TOP_TB_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VFLAGS) $(TOP_DEFS_$*) -f $(RTL_DIR)/lkb_$*.f $(TOP_CHECKERS) $(TOP_TB_SRC) --Mdir $(@D) -o Vlkb_tb_top \
	  > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

# Known issues, listed in doc/verification.rst. A run of a test in
# TOP_KNOWN_TARGET_MISS whose only failures are missed cycle targets, or any
# failing run of a test in TOP_KNOWN_FAIL, is reported and does not fail the
# target. Every other failure does.
TOP_KNOWN_TARGET_MISS :=
TOP_KNOWN_FAIL :=

# $(1) build, $(2) test, $(3) make target, $(4) watchdog, $(5) extra plusargs
define top_run
	@log=$(BUILD)/top-$(1)/$(3)-$(2).log; \
	$(BUILD)/top-$(1)/Vlkb_tb_top +TEST=$(2) +SEED=$(TOP_SEED) +TARGET=$(3) +WATCHDOG=$(4) $(TOP_RUN_FLAGS) $(5) \
	  > $$log 2>&1; rc=$$?; \
	last=$$(tail -n 1 $$log); \
	echo "$(3) $(1) $(2): $$last"; \
	grep -h -e '^target ' -e '^measured ' $$log || true; \
	if [ $$rc -ne 0 ] || ! echo "$$last" | grep -Eq '^[0-9]+ passed, [0-9]+ failed$$' \
	  || ! echo "$$last" | grep -Eq ' 0 failed$$'; then \
	  grep -m 20 -e FAIL -e Error $$log; \
	  if echo " $(TOP_KNOWN_FAIL) " | grep -q " $(2) "; then \
	    echo "$(3) $(1) $(2): known issue"; \
	  elif echo " $(TOP_KNOWN_TARGET_MISS) " | grep -q " $(2) " \
	    && echo "$$last" | grep -Eq '^[0-9]+ passed, [0-9]+ failed$$' \
	    && ! grep -e '^FAIL' $$log | grep -vq '^FAIL: target .* over the limit of'; then \
	    echo "$(3) $(1) $(2): known issue, cycle target missed"; \
	  else exit 1; fi; fi
endef

# Fault tests run every case, then fail if any failed, so that one failing
# case does not hide the others
test-top-fault: $(BUILD)/top-reduced/Vlkb_tb_top
	@failed=0; for t in $(TOP_FAULT_TESTS); do \
	  $(MAKE) --no-print-directory top-fault-run-$$t || failed=$$((failed + 1)); done; \
	if [ $$failed -ne 0 ]; then echo "test-top-fault: $$failed fault tests failed"; exit 1; fi
	@echo "test-top-fault: all fault tests passed"

top-fault-run-%: $(BUILD)/top-reduced/Vlkb_tb_top
	$(call top_run,reduced,$*,test-top-fault,$(TOP_WATCHDOG_reduced),)

top-run-reduced-%: $(BUILD)/top-reduced/Vlkb_tb_top
	$(call top_run,reduced,$*,test-top,$(TOP_WATCHDOG_reduced),)

top-run-full-%: $(BUILD)/top-full/Vlkb_tb_top
	$(call top_run,full,$*,test-top,$(TOP_WATCHDOG_full),)

top-run-perf-%: $(BUILD)/top-full/Vlkb_tb_top
	$(call top_run,full,$*,test-top-perf,$(TOP_WATCHDOG_perf),+LONG)
