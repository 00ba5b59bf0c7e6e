MUTANT_TABLE := dv/mutants/table.tsv
MUTANT_UNITS ?=

# every row, or the units named in MUTANT_UNITS
.PHONY: mutants
mutants:
	@scripts/mutants/run.sh $(MUTANT_TABLE) $(MUTANT_UNITS)

# one unit: make mutants-jrb_rand
mutants-%:
	@scripts/mutants/run.sh $(MUTANT_TABLE) $*

# top and sources of a test, for the build check
mutant-sources-%:
	@echo $($*_TOP) $($*_ARGS)
