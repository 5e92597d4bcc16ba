# lkb_opmem unit tests

UNIT_TESTS += test-opmem

.PHONY: test-opmem

test-opmem:
	$(MAKE) -C dv/unit/opmem test BUILD=$(abspath $(BUILD))/opmem RTL_DIR=$(abspath $(RTL_DIR))
