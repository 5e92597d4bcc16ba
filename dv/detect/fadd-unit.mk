# Detection coverage of lkb_fadd with the units that check its results (make detect-fadd,
# detect-sample-fadd)

DETECT_FADD_SEED ?= 1

# Every opcode that MONTMUL, MODEXP and RSA_CRT jobs issue to lkb_fadd
DETECT_FADD_OPCODES := MM PROD PRODNT ADD CMP DBL CANON COPY NINV MSUB NORM POW2

DETECT_DEPS_fadd := dv/detect/lkb_fadd_detect.v
DETECT_CUT_fadd := dv/detect/fadd_cut.tcl

$(eval $(call detect_unit,fadd,lkb_fadd_detect,synth-fadd-detect))

# The trace counts only when its test passes and it has every opcode
$(DETECT_DIR)/fadd.trace: $(DETECT_MODEL)
	@mkdir -p $(@D)
	rm -f $@
	$(DETECT_MODEL) +TEST=detect_fadd +SEED=$(DETECT_FADD_SEED) +TARGET=detect-fadd \
	  +WATCHDOG=$(TOP_WATCHDOG_full) $(TOP_RUN_FLAGS) +FADD_TRACE=$@.part > $(DETECT_DIR)/fadd-trace.log 2>&1; \
	  rc=$$?; grep -E -e '^fadd trace:' -e '^[0-9]+ passed, [0-9]+ failed$$' $(DETECT_DIR)/fadd-trace.log; \
	  [ $$rc -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed$$' $(DETECT_DIR)/fadd-trace.log || exit 1; \
	  for opcode in $(DETECT_FADD_OPCODES); do \
	    grep -Eq "^fadd trace:.* $$opcode [0-9]+" $(DETECT_DIR)/fadd-trace.log \
	      || { echo "fadd trace: no $$opcode operation"; exit 1; }; done; \
	  mv $@.part $@
