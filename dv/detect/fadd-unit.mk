# Detection coverage of lkb_fadd (make detect-fadd)

DETECT_FADD_DIR := $(BUILD)/detect-fadd
DETECT_FADD_SEED ?= 1
DETECT_FADD_NETLIST := $(BUILD)/syn/lkb_fadd/results/asap7/lkb_fadd/base/1_2_yosys.v
DETECT_FADD_TRACE := $(DETECT_FADD_DIR)/fadd-$(DETECT_FADD_SEED).trace

# Full-size model with the library PE and the trace recorder bound into lkb_top
$(DETECT_FADD_DIR)/Vlkb_tb_top: $(TOP_PE_LIB) $(TOP_TB_DEPS) dv/detect/lkb_fadd_trace.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VFLAGS) $(TOP_DEFS_full) $(filter-out %/lkb_mmpe.v,$(call TOP_FILES,full)) \
	  $(TOP_PE_DIR)/lkb_mmpe.sv $(abspath $(TOP_PE_LIB)) $(filter-out $(TOP_PE_CHECKERS),$(TOP_CHECKERS)) \
	  $(TOP_FULL_TB_SRC) dv/detect/lkb_fadd_trace.sv --Mdir $(@D) -o Vlkb_tb_top \
	  > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

# The test must pass, or the trace is not used
$(DETECT_FADD_TRACE): $(DETECT_FADD_DIR)/Vlkb_tb_top
	$(DETECT_FADD_DIR)/Vlkb_tb_top +TEST=detect_fadd +SEED=$(DETECT_FADD_SEED) +TARGET=detect-fadd \
	  +WATCHDOG=$(TOP_WATCHDOG_full) $(TOP_RUN_FLAGS) +FADD_TRACE=$@.part > $(DETECT_FADD_DIR)/trace.log 2>&1; \
	  rc=$$?; grep -E -e '^fadd trace:' -e '^[0-9]+ passed, [0-9]+ failed$$' $(DETECT_FADD_DIR)/trace.log; \
	  [ $$rc -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed$$' $(DETECT_FADD_DIR)/trace.log && mv $@.part $@

.PHONY: detect-fadd-trace
detect-fadd-trace: $(DETECT_FADD_TRACE)
