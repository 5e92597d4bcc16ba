# Top-level testbench: builds in $(BUILD)/top-<build>/, one run per test

TOP_TB_SRC := dv/tb/lkb_tb_if.sv dv/tb/lkb_tb_pkg.sv dv/tb/lkb_tb_top.sv dv/tb/lkb_fault_inject.sv \
  dv/tb/lkb_retry_monitor.sv dv/tb/lkb_bn_dpi.c
TOP_CHECKERS := $(sort $(wildcard $(RTL_DIR)/checkers/*.sv))
TOP_RTL_DEPS := $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.vh $(RTL_DIR)/*.f $(RTL_DIR)/checkers/*.sv $(RTL_DIR)/models/*.v)
TOP_TB_DEPS := $(TOP_TB_SRC) $(wildcard dv/tb/*.svh) $(TOP_RTL_DEPS)
TOP_VFLAGS := --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique $(VL_JOBS) \
  -I$(RTL_DIR) -Idv/tb --top-module lkb_tb_top -LDFLAGS -lcrypto
TOP_RUN_FLAGS := +verilator+rand+reset+2 +verilator+quiet
TOP_SEED ?= 1

TOP_DEFS_reduced := +define+LKB_NUM_PE=4 +define+LKB_MAX_WORDS=16
TOP_DEFS_full :=

TOP_REDUCED_TESTS := model regs crt crt_blind lengths corners random queue zeroize reset irq window abort first_access
TOP_FULL_TESTS := mul_target rsa1024 rsa2048
TOP_PERF_TESTS := rsa2048 rsa4096 rsa2048_retired rsa4096_retired mul_retired crt_full corners_full lengths
TOP_FAULT_TESTS := transient_precompute transient_exponent transient_verify transient_fix \
  transient_fadd transient_retry retire retire_second fixbus abort_lock abort_release r1_iter r2_exponent \
  r2_length r3_sweep r4_fadd r5_tag selects selects_crt reset_sweep fixbus_perm fixpass_pe len_flip \
  tagvalid_flip wrpath_flip vec_faults fadd_ctl mm_lenb seq_frame seq_job \
  seq_issue seq_state chain_retry chain_sources csa_layers mask_copy
TOP_FAULT_TESTS += pe_qf_flip pe_link0_flip pe_valid_flip pe_emit_words_flip pe_words_flip
TOP_FAULT_TESTS += fixin_pe
TOP_RETRY_TESTS := retry_rollback retry_two_chains retry_other_pe retry_same_pe retry_third \
  retry_permanent retry_permanent_start retry_last_mm retry_soak_a retry_soak_b retry_soak_c \
  retry_soak_pe retry_dst_bank retry_dst_bank_exp
TOP_FAULT_TESTS += seq_erow
TOP_RETRY_TESTS += retry_two_transients
TOP_REDUCED_TESTS += exp_lengths first_cycle
TOP_FAULT_TESTS += seq_ckpt retire_third sched_state
TOP_FAULT_TESTS += fadd_hold
TOP_REDUCED_TESTS += sweep_write_zeroize sweep_write_lock sweep_read flush_abort flush_job_end \
  flush_abort_end lock_order short_reset short_reset_busy
TOP_FAULT_TESTS += reset_sweep_short

# Cycle watchdogs; a test still running at its limit fails
TOP_WATCHDOG_reduced := 4000000
TOP_WATCHDOG_full := 1500000
TOP_WATCHDOG_perf := 20000000

TOP_TESTS += test-top test-top-fault test-top-retry
CI_FIRST += $(BUILD)/top-full/Vlkb_tb_top

.PHONY: test-top test-top-perf test-top-fault test-top-retry

test-top: $(addprefix top-run-reduced-,$(TOP_REDUCED_TESTS)) $(addprefix top-run-full-,$(TOP_FULL_TESTS))
	@echo "test-top: all top-level tests passed"

test-top-perf: $(addprefix top-run-perf-,$(TOP_PERF_TESTS))
	@echo "test-top-perf: all long top-level runs passed"

# File lists with their paths under RTL_DIR, so that a mutant run builds its own copy
TOP_FILES = $(patsubst rtl/%,$(RTL_DIR)/%,$(shell grep -v '^//' $(RTL_DIR)/lkb_$(1).f))

# Flat models with the fault injector: $(1) model folder, $(2) file list
define top_flat_model
$$(BUILD)/top-$(1)/Vlkb_tb_top: $$(TOP_TB_DEPS)
	@mkdir -p $$(@D)
	$$(VERILATOR) $$(TOP_VFLAGS) $$(TOP_DEFS_$(2)) $$(call TOP_FILES,$(2)) $$(TOP_CHECKERS) $$(TOP_TB_SRC) \
	  --Mdir $$(@D) -o Vlkb_tb_top > $$(@D)/build.log 2>&1 || (tail -n 40 $$(@D)/build.log; exit 1)
endef

$(eval $(call top_flat_model,reduced,reduced))

# The long runs retire a PE by a permanent fault before they measure, so they
# need the fault injector and a flat full-size model of their own
$(eval $(call top_flat_model,perf,full))

# The full-size model verilates the PE once, as a library behind a generated
# wrapper, because a flat build emits a copy of the PE for each of the 32
# instances. The library is compiled with -O2 because the PEs take most of the
# simulation time. Nothing can reach inside a library PE, so this model leaves
# out the fault injector, and the checkers are read into the library as well,
# where those bound inside the PE take effect. Fault tests run on the reduced
# model.
TOP_PE_DIR := $(BUILD)/top-full/pe
TOP_PE_LIB := $(TOP_PE_DIR)/liblkb_mmpe.a
TOP_PE_CHECKERS = $(shell grep -l '^bind lkb_mmpe ' $(TOP_CHECKERS) /dev/null)
TOP_FULL_TB_SRC := $(filter-out %/lkb_fault_inject.sv %/lkb_retry_monitor.sv,$(TOP_TB_SRC))

$(TOP_PE_LIB): $(TOP_RTL_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --build --no-timing --assert -Wno-fatal --x-assign unique --x-initial unique $(VL_JOBS) \
	  -CFLAGS -O2 $(TOP_DEFS_full) -I$(RTL_DIR) --top-module lkb_mmpe --lib-create lkb_mmpe --prefix Vlkb_mmpe_lib \
	  $(call TOP_FILES,full) $(TOP_CHECKERS) --Mdir $(@D) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

# Other fragments add passive recorders to this model with TOP_FULL_EXTRA
$(BUILD)/top-full/Vlkb_tb_top: $(TOP_PE_LIB) $(TOP_TB_DEPS)
	$(VERILATOR) $(TOP_VFLAGS) $(TOP_DEFS_full) $(filter-out %/lkb_mmpe.v,$(call TOP_FILES,full)) \
	  $(TOP_PE_DIR)/lkb_mmpe.sv $(abspath $(TOP_PE_LIB)) $(filter-out $(TOP_PE_CHECKERS),$(TOP_CHECKERS)) \
	  $(TOP_FULL_TB_SRC) $(TOP_FULL_EXTRA) --Mdir $(@D) -o Vlkb_tb_top > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

# Known issues, listed in doc/verification.rst. A run of a test in
# TOP_KNOWN_TARGET_MISS whose only failures are missed cycle targets, or any
# failing run of a test in TOP_KNOWN_FAIL, is reported and does not fail the
# target. Every other failure does.
TOP_KNOWN_TARGET_MISS :=
TOP_KNOWN_FAIL :=

# $(1) build, $(2) test, $(3) make target, $(4) watchdog, $(5) extra plusargs,
# $(6) keep going. The verdict (pass, known or fail) goes next to the log. A
# failing run fails its make target unless $(6) is set.
define top_run
	@log=$(BUILD)/top-$(1)/$(3)-$(2).log; rm -f $$log.verdict; \
	$(BUILD)/top-$(1)/Vlkb_tb_top +TEST=$(2) +SEED=$(TOP_SEED) +TARGET=$(3) +WATCHDOG=$(4) $(TOP_RUN_FLAGS) $(5) \
	  > $$log 2>&1; rc=$$?; \
	last=$$(tail -n 1 $$log); \
	echo "$(3) $(1) $(2): $$last"; \
	grep -h -e '^target ' -e '^measured ' $$log || true; \
	verdict=pass; \
	if [ $$rc -ne 0 ] || ! echo "$$last" | grep -Eq '^[0-9]+ passed, [0-9]+ failed$$' \
	  || ! echo "$$last" | grep -Eq ' 0 failed$$'; then \
	  grep -m 20 -e FAIL -e Error $$log; \
	  if echo " $(TOP_KNOWN_FAIL) " | grep -q " $(2) "; then \
	    verdict=known; echo "$(3) $(1) $(2): known issue"; \
	  elif echo " $(TOP_KNOWN_TARGET_MISS) " | grep -q " $(2) " \
	    && echo "$$last" | grep -Eq '^[0-9]+ passed, [0-9]+ failed$$' \
	    && ! grep -e '^FAIL' $$log | grep -vq '^FAIL: target .* over the limit of'; then \
	    verdict=known; echo "$(3) $(1) $(2): known issue, cycle target missed"; \
	  else verdict=fail; echo "$(3) $(1) $(2): FAILED"; fi; fi; \
	echo $$verdict > $$log.verdict; \
	[ $$verdict != fail ]$(if $(6), || true)
endef

# Fault tests run in parallel and every case runs, then the target fails if
# any failed, so that one failing case does not hide the others
TOP_FAULT_RUNS = $(addprefix top-fault-run-,$(TOP_FAULT_TESTS))

test-top-fault: $(TOP_FAULT_RUNS)
	@failed=""; for t in $(TOP_FAULT_TESTS); do \
	  grep -qsx -e pass -e known $(BUILD)/top-reduced/test-top-fault-$$t.log.verdict || failed="$$failed $$t"; \
	done; \
	if [ -n "$$failed" ]; then echo "test-top-fault: fault tests failed:$$failed"; exit 1; fi
	@echo "test-top-fault: all fault tests passed"

top-fault-run-%: $(BUILD)/top-reduced/Vlkb_tb_top
	$(call top_run,reduced,$*,test-top-fault,$(TOP_WATCHDOG_reduced),,keep going)

# Retry tests of one chain, run like the fault tests
TOP_RETRY_RUNS = $(addprefix top-retry-run-,$(TOP_RETRY_TESTS))

test-top-retry: $(TOP_RETRY_RUNS)
	@failed=""; for t in $(TOP_RETRY_TESTS); do \
	  grep -qsx -e pass -e known $(BUILD)/top-reduced/test-top-retry-$$t.log.verdict || failed="$$failed $$t"; \
	done; \
	if [ -n "$$failed" ]; then echo "test-top-retry: retry tests failed:$$failed"; exit 1; fi
	@echo "test-top-retry: all retry tests passed"

top-retry-run-%: $(BUILD)/top-reduced/Vlkb_tb_top
	$(call top_run,reduced,$*,test-top-retry,$(TOP_WATCHDOG_reduced),,keep going)

top-run-reduced-%: $(BUILD)/top-reduced/Vlkb_tb_top
	$(call top_run,reduced,$*,test-top,$(TOP_WATCHDOG_reduced),)

top-run-full-%: $(BUILD)/top-full/Vlkb_tb_top
	$(call top_run,full,$*,test-top,$(TOP_WATCHDOG_full),)

top-run-perf-%: $(BUILD)/top-perf/Vlkb_tb_top
	$(call top_run,perf,$*,test-top-perf,$(TOP_WATCHDOG_perf),+LONG)
