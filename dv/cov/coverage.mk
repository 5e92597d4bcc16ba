# Line and functional coverage: the test targets again, on coverage models in
# build folders of their own, then one merged database and a report

COV_DIR := dv/cov
COV_CI_BUILD := $(BUILD)/cov-ci
COV_FULL_BUILD := $(BUILD)/cov-full
COV_JOBS ?= $(JOBS)
VERILATOR_COVERAGE ?= verilator_coverage

# dv/cov/bin/verilator goes first on PATH, so that every Verilator build of the
# sub-make, including those that call verilator by name, is a coverage build
COV_VERILATOR_REAL := $(shell command -v $(VERILATOR))
COV_MAKE = PATH=$(abspath $(COV_DIR)/bin):$$PATH VERILATOR_REAL=$(COV_VERILATOR_REAL) \
	$(MAKE) --no-print-directory -j$(COV_JOBS) VERILATOR=verilator

# The unit tests of make test, with the full-size datapath model only in the full merge
COV_UNIT_CI := $(filter-out test-datapath-full,$(UNIT_TESTS))
COV_TOP_CI := $(addprefix top-run-reduced-,$(TOP_REDUCED_TESTS)) test-top-fault test-top-retry

# The reduced run takes one seed of the datapath tests
COV_CI_VARS := BUILD=$(COV_CI_BUILD) DP_SEEDS_reduced=1

.PHONY: coverage coverage-ci coverage-ci-run coverage-full-run

coverage-ci-run:
	@rm -rf $(COV_CI_BUILD)/report && find $(COV_CI_BUILD) -name '*.dat' -path '*/covdata/*' -delete 2>/dev/null; true
	$(COV_MAKE) $(COV_CI_VARS) $(COV_UNIT_CI) $(COV_TOP_CI)

# Reduced-size runs only: the functional bins of lengths past 16 words and of
# the full-size runs stay holes here and are reached by make coverage
coverage-ci: coverage-ci-run
	python3 scripts/cov_report.py --tool $(VERILATOR_COVERAGE) --build $(COV_CI_BUILD) --rtl $(RTL_DIR) \
	  --bins $(COV_DIR)/bins.tsv --lines $(COV_DIR)/lines.tsv --scope ci

coverage-full-run:
	@rm -rf $(COV_FULL_BUILD)/report && find $(COV_FULL_BUILD) -name '*.dat' -path '*/covdata/*' -delete 2>/dev/null; true
	$(COV_MAKE) BUILD=$(COV_FULL_BUILD) $(UNIT_TESTS) test-top test-top-fault test-top-retry

coverage: coverage-full-run
	python3 scripts/cov_report.py --tool $(VERILATOR_COVERAGE) --build $(COV_FULL_BUILD) --rtl $(RTL_DIR) \
	  --bins $(COV_DIR)/bins.tsv --lines $(COV_DIR)/lines.tsv --scope full
