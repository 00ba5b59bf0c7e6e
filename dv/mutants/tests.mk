MUTANT_TABLE := dv/mutants/table.tsv
MUTANT_UNITS ?=

# The proofs of the rows noted equivalent run beside the mutant runs.
define run_mutants
scripts/mutants/run.sh $(MUTANT_TABLE) $(1) & runs=$$!; \
dv/mutants/prove.sh $(MUTANT_TABLE) $(1); proofs=$$?; \
wait $$runs; [ $$? -eq 0 ] && [ $$proofs -eq 0 ]
endef

# every row, or the units named in MUTANT_UNITS
.PHONY: mutants
mutants:
	@$(call run_mutants,$(MUTANT_UNITS))

# one unit: make mutants-jrb_rand
mutants-%:
	@$(call run_mutants,$*)

# top and sources of a test, for the build check
mutant-sources-%:
	@echo $($*_TOP) $($*_ARGS)
