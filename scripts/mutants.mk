# Mutant runs: each unit's share of dv/mutants/mutants.tsv against its own test

MUTANT_UNITS ?= opmem regs fmgr seq
MUTANT_IDS := $(shell python3 scripts/mutants.py ids --units "$(MUTANT_UNITS)")

.PHONY: mutants mutants-draw

# One make target per row, so that the rows share the cores with everything
# else, and then one report that fails unless every row is killed or waived
mutants: $(addprefix mutant-run-,$(MUTANT_IDS))
	python3 scripts/mutants.py report --units "$(MUTANT_UNITS)" --build $(BUILD)

mutant-run-%:
	@python3 scripts/mutants.py run --ids $* --build $(BUILD)

# Drop the rows whose line is gone or that do not build, and draw new rows
# until every unit has its share again
mutants-draw:
	python3 scripts/mutants.py draw
