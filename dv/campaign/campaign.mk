# Transient-recovery campaign: flat models with snapshots by fork(), in $(BUILD)/campaign-<build>/

CAMP_DIR := dv/campaign
CAMP_SRC := $(CAMP_DIR)/lkb_camp_monitor.sv $(CAMP_DIR)/lkb_camp_dpi.c
CAMP_DEPS := $(CAMP_SRC) $(CAMP_DIR)/lkb_camp_tests.svh $(TOP_TB_DEPS)
CAMP_PY := python3 $(CAMP_DIR)/campaign.py
CAMP_MACRO_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib

# Full campaign: two RSA-2048 keys, each with two blinded exponents and
# messages (key:seed), 500 flips per group spread evenly over the jobs. Every
# job runs at once. CAMP_PARALLEL simulations run at a time over all of them,
# and CAMP_CONFIRM percent of the flips are carried to the end of the job after
# they converge. Each job keeps at most CAMP_MAX forked runs, running or waiting
# for a slot, because every one holds its own snapshot. It must stay above the
# number of runs of one job that go on to the end at the same time, or the job
# waits for them.
CAMP_JOBS_full := 2048_a:1 2048_a:2 2048_b:1 2048_b:2
CAMP_PER_GROUP_full := 500
CAMP_PARALLEL_full := 6
CAMP_MAX_full := 64
CAMP_CONFIRM_full := 2.5
CAMP_WATCHDOG_full := 20000000
# The CI sample: one 512-bit job of the reduced build, 10 flips per group
CAMP_JOBS_reduced := 0512_a:1
CAMP_PER_GROUP_reduced := 10
CAMP_PARALLEL_reduced := 4
CAMP_MAX_reduced := 8
CAMP_CONFIRM_reduced := 10
CAMP_WATCHDOG_reduced := 4000000

CAMP_RUN ?= run

# Retry limit of RSA-2048: one 1,024-bit multiplication (127 cycles) plus 100.
# The sample prints its retry costs without a limit.
CAMP_RETRY_LIMIT_full := 227
CAMP_RETRY_LIMIT_reduced := 0

# State list of the elaborated design, then the generated digest and flip module
.PRECIOUS: $(BUILD)/campaign-%/design.json $(BUILD)/campaign-%/lkb_camp_state.sv
$(BUILD)/campaign-%/design.json: $(TOP_RTL_DEPS)
	@mkdir -p $(@D)
	@test -f $(CAMP_MACRO_LIB) || { echo "missing $(CAMP_MACRO_LIB)"; exit 1; }
	$(YOSYS) -q -l $(@D)/yosys.log -p "read_liberty -lib $(CAMP_MACRO_LIB); \
	  read_slang -I$(RTL_DIR) $$(grep -E '^\+define\+' $(RTL_DIR)/lkb_$*.f | sed -e 's/^+define+/-D /' | tr '\n' ' ') \
	  $$(grep -E '^rtl/' $(RTL_DIR)/lkb_$*.f | grep -v '/models/' | sed -e 's|^rtl/|$(RTL_DIR)/|' | tr '\n' ' ') --top lkb_top; \
	  hierarchy -top lkb_top; proc; opt_clean; write_json $@" > /dev/null

$(BUILD)/campaign-%/lkb_camp_state.sv: $(BUILD)/campaign-%/design.json $(CAMP_DIR)/gen_state.py
	python3 $(CAMP_DIR)/gen_state.py $< --sv $@ --targets $(@D)/targets.txt

$(BUILD)/campaign-%/Vlkb_tb_top: $(BUILD)/campaign-%/lkb_camp_state.sv $(CAMP_DEPS)
	$(VERILATOR) $(TOP_VFLAGS) $(TOP_DEFS_$*) +define+LKB_CAMPAIGN -I$(CAMP_DIR) $(call TOP_FILES,$*) \
	  $(TOP_CHECKERS) $(TOP_TB_SRC) $(CAMP_SRC) $< --Mdir $(@D) -o Vlkb_tb_top \
	  > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

# $(1) build. Fault-free runs of every job, the plan, then the forked runs of
# every job and the summary. With CAMP_RESUME set, the fault-free runs of the
# last run are kept, which is safe because the parent of the forked runs
# checks every commit digest of its job against them. CAMP_ONLY names a file
# of flip numbers, and the plan keeps those flips alone. Runs of one build
# share the fault-free runs and the slots, and each has its own folder
# (CAMP_RUN), so two parts of a campaign can run side by side. CAMP_ARGS goes to the
# forked runs (+CAMP_SKEW=1 must make every carried run disagree).
define camp_run
	@dir=$(BUILD)/campaign-$(1); run=$$dir/$(CAMP_RUN); jobs="$(CAMP_JOBS_$(1))"; count=$$(echo $$jobs | wc -w); \
	failed=0; begin=$$(date +%s); slots="+CAMP_SLOTS=$$dir/slots +CAMP_PARALLEL=$(CAMP_PARALLEL_$(1))"; \
	mkdir -p $$dir/slots; \
	if [ -n "$(CAMP_RESUME)" ] && [ -f $$dir/golden$$((count - 1)).txt ]; then \
	  echo "$(2): fault-free runs kept from the last run"; \
	else \
	  rm -f $$dir/golden*; index=0; pids=""; \
	  for job in $$jobs; do \
	    key=$${job%%:*}; seed=$${job##*:}; \
	    $$dir/Vlkb_tb_top +TEST=campaign +SEED=$$seed +CAMP_KEY=$$key +WATCHDOG=$(CAMP_WATCHDOG_$(1)) \
	      +TARGET=$(2) +CAMP_GOLDEN=$$dir/golden$$index.txt $$slots $(TOP_RUN_FLAGS) \
	      > $$dir/golden$$index.log 2>&1 & pids="$$pids $$!"; \
	    index=$$((index + 1)); \
	  done; \
	  for pid in $$pids; do wait $$pid || failed=1; done; \
	fi; \
	for log in $$dir/golden*.log; do \
	  echo "$(2) fault-free run $$log: $$(tail -n 1 $$log)"; grep -h '^measured\|^FAIL' $$log; \
	  tail -n 1 $$log | grep -Eq '^[0-9]+ passed, 0 failed$$' || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "$(2): a fault-free run failed"; exit 1; fi; \
	rm -rf $$run; mkdir -p $$run; \
	goldens=""; plans=""; results=""; \
	for index in $$(seq 0 $$((count - 1))); do \
	  goldens="$$goldens $$dir/golden$$index.txt"; plans="$$plans $$run/plan$$index.txt"; \
	  results="$$results $$run/results$$index.txt"; \
	done; \
	$(CAMP_PY) plan --targets $$dir/targets.txt --golden $$goldens --plans $$plans \
	  --per-group $(CAMP_PER_GROUP_$(1)) --confirm $(CAMP_CONFIRM_$(1)) $(if $(CAMP_ONLY),--only $(CAMP_ONLY)) \
	  || exit 1; \
	index=0; pids=""; \
	for job in $$jobs; do \
	  key=$${job%%:*}; seed=$${job##*:}; \
	  $$dir/Vlkb_tb_top +TEST=campaign +SEED=$$seed +CAMP_KEY=$$key +WATCHDOG=$(CAMP_WATCHDOG_$(1)) \
	    +TARGET=$(2) +CAMP_GOLDEN=$$dir/golden$$index.txt +CAMP_PLAN=$$run/plan$$index.txt \
	    +CAMP_RESULTS=$$run/results$$index.txt +CAMP_MAX=$(CAMP_MAX_$(1)) $$slots $(CAMP_ARGS) $(TOP_RUN_FLAGS) \
	    > $$run/fork$$index.log 2>&1 & pids="$$pids $$!"; \
	  index=$$((index + 1)); \
	done; \
	for pid in $$pids; do wait $$pid; done; \
	for index in $$(seq 0 $$((count - 1))); do \
	  log=$$run/fork$$index.log; echo "$(2) forked runs of job $$index: $$(tail -n 1 $$log)"; grep -h '^measured' $$log; \
	  tail -n 1 $$log | grep -Eq '^[0-9]+ passed, 0 failed$$' || { grep -h '^FAIL' $$log | head -n 20; failed=1; }; \
	done; \
	$(CAMP_PY) summary --name $(2) --plans $$plans --results $$results --targets $$dir/targets.txt \
	  --retry-limit $(CAMP_RETRY_LIMIT_$(1)) $(3) | tee $$run/summary.txt; \
	status=$${PIPESTATUS[0]}; \
	echo "$(2): $$(( $$(date +%s) - begin )) s wall time, $(CAMP_PARALLEL_$(1)) simulations at a time"; \
	[ $$failed -eq 0 ] && [ $$status -eq 0 ]
endef

.PHONY: campaign-recovery campaign-recovery-sample

campaign-recovery: $(BUILD)/campaign-full/Vlkb_tb_top
	$(call camp_run,full,campaign-recovery,--target 95 --cost-check)

campaign-recovery-sample: $(BUILD)/campaign-reduced/Vlkb_tb_top
	$(call camp_run,reduced,campaign-recovery-sample,)

# The sample runs in CI with the other top-level tests
TOP_TESTS += campaign-recovery-sample
CI_FIRST += $(BUILD)/campaign-reduced/Vlkb_tb_top
