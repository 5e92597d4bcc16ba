# PE 16 of the full-size array, recorded in a top-level run of random MONTMUL jobs and a MODEXP

$(eval $(call detect_unit,pe,lkb_mmpe,synth-pe))

$(DETECT_DIR)/pe.trace: $(DETECT_MODEL)
	@mkdir -p $(@D)
	$(DETECT_MODEL) +TEST=detect +SEED=$(DETECT_SEED) +WATCHDOG=$(TOP_WATCHDOG_full) $(TOP_RUN_FLAGS) \
	  +DETECT_PE=$@.tmp > $(DETECT_DIR)/pe-run.log 2>&1 \
	  || { tail -n 20 $(DETECT_DIR)/pe-run.log; exit 1; }
	@tail -n 1 $(DETECT_DIR)/pe-run.log | grep -Eq '^[0-9]+ passed, 0 failed$$' \
	  || { echo "detect test run failed"; tail -n 20 $(DETECT_DIR)/pe-run.log; exit 1; }
	mv $@.tmp $@
