# Register header against doc/interface.rst, the RTL's defines and the registers on the bus

TOP_TESTS += test-regmap

REGMAP_DIR := $(BUILD)/regmap

.PHONY: test-regmap

# The table hands the header's values to the top-level test regmap, which
# reads and writes every register and offset through the AXI4-Lite agent
test-regmap: $(BUILD)/top-reduced/Vlkb_tb_top
	@mkdir -p $(REGMAP_DIR)
	python3 scripts/regmap_check.py --doc doc/interface.rst --header sw/lkb_pka_regs.h \
	  --defs $(RTL_DIR)/lkb_defs.vh --table $(REGMAP_DIR)/regmap.txt
	@log=$(REGMAP_DIR)/bus.log; \
	$(BUILD)/top-reduced/Vlkb_tb_top +TEST=regmap +REGMAP=$(REGMAP_DIR)/regmap.txt +SEED=$(TOP_SEED) \
	  +TARGET=test-regmap +WATCHDOG=$(TOP_WATCHDOG_reduced) $(TOP_RUN_FLAGS) > $$log 2>&1; rc=$$?; \
	last=$$(tail -n 1 $$log); \
	echo "test-regmap: $$last"; \
	if [ $$rc -ne 0 ] || ! echo "$$last" | grep -Eq '^[0-9]+ passed, 0 failed$$'; then \
	  grep -m 20 -e FAIL -e Error $$log; echo "test-regmap: FAILED, see $$log"; exit 1; fi
