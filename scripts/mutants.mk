# Mutant runs: each unit's share of dv/mutants/mutants.tsv against its own test,
# and the checker rows of dv/mutants/checkers.tsv

MUTANT_UNITS ?= opmem regs fmgr seq mmarray fadd resid
MUTANT_ROWS := $(shell python3 scripts/mutants.py ids --units "$(MUTANT_UNITS)")
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))

.PHONY: mutants mutants-draw mutants-checkers mutants-locate mutants-checkers-locate

# One make target per row, so that the rows share the cores with everything
# else, and then one report that fails unless every row is killed, waived or
# listed as a known issue
mutants: $(addprefix mutant-run-,$(MUTANT_IDS))
	python3 scripts/mutants.py report --units "$(MUTANT_UNITS)" --build $(BUILD)

mutant-run-%: | mutants-locate
	@python3 scripts/mutants.py run --ids $* --build $(BUILD)

# Every row must be found before any runs: a table with a repeated id, or a
# row whose line is gone or cannot be told from other lines of the same text,
# stops the run here
mutants-locate:
	python3 scripts/mutants.py locate

# A row waits for its unit's own test to pass, which also fills the compiler
# cache with the unchanged objects of its testbench. make ci runs the unit
# tests on the coverage models instead, and a unit test that fails on the
# unchanged RTL fails coverage-ci. There the first row of each test fills the
# cache for the others (the precompiled header, the slow code and Verilator's
# runtime), so the other rows wait for it.
ifeq ($(filter ci,$(MAKECMDGOALS)),)
$(foreach row,$(MUTANT_ROWS),$(eval mutant-run-$(subst :,: | ,$(row))))
else
MUTANT_TESTS := $(sort $(foreach row,$(MUTANT_ROWS),$(word 2,$(subst :, ,$(row)))))
MUTANT_IDS_OF = $(foreach row,$(MUTANT_ROWS),$(if $(filter $(1),$(word 2,$(subst :, ,$(row)))),$(firstword $(subst :, ,$(row)))))
$(foreach test,$(MUTANT_TESTS),$(if $(word 2,$(call MUTANT_IDS_OF,$(test))),$(eval \
  $(addprefix mutant-run-,$(wordlist 2,$(words $(call MUTANT_IDS_OF,$(test))),$(call MUTANT_IDS_OF,$(test)))): \
  | mutant-run-$(firstword $(call MUTANT_IDS_OF,$(test))))))
endif

# Drop the rows whose line is gone or that do not build, and draw new rows
# until every unit has its share again
mutants-draw:
	python3 scripts/mutants.py draw

# Checker rows: one per alarm source, each run against its own fault test, outside CI.
# Every row builds a reduced top-level or datapath model of its own.
CHECKER_IDS := $(shell python3 scripts/mutants.py ids --group checkers)

mutants-checkers: $(addprefix mutant-checker-run-,$(CHECKER_IDS))
	python3 scripts/mutants.py report --group checkers --build $(BUILD)

mutant-checker-run-%: | mutants-checkers-locate
	@python3 scripts/mutants.py run --group checkers --ids $* --build $(BUILD)

mutants-checkers-locate:
	python3 scripts/mutants.py locate --group checkers
