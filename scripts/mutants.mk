# Mutant runs: each unit's share of dv/mutants/mutants.tsv against its own test

MUTANT_UNITS ?= opmem regs fmgr seq

.PHONY: mutants

mutants:
	python3 scripts/mutants.py run --units "$(MUTANT_UNITS)" --build $(BUILD) --jobs $(JOBS)
