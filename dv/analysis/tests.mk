# Script checks on dumps written by top-level tests: make analysis, or make analysis-NAME.
ANALYSIS_TESTS := fit_decay demod_check fit_decay2 fit_irb1 fit_irb2

fit_decay_SOURCE := top_rb1_decay
fit_decay_DUMP = $(BUILD)/test/top_rb1_decay.records
demod_check_SOURCE := top_weights_window
demod_check_DUMP = $(BUILD)/test/top_weights_window.demod
fit_decay2_SOURCE := top_rb2_decay
fit_decay2_DUMP = $(BUILD)/test/top_rb2_decay.records
fit_irb1_SCRIPT := fit_irb
fit_irb1_SOURCE := top_irb1_extra
fit_irb1_DUMP = $(BUILD)/test/top_irb1_extra.records
# the two-qubit reference decay is the one of top_rb2_decay
fit_irb2_SCRIPT := fit_irb
fit_irb2_SOURCE := top_irb2_cz top_rb2_decay
fit_irb2_DUMP = $(BUILD)/test/top_irb2_cz.records $(BUILD)/test/top_rb2_decay.records

.PHONY: analysis

# A dump is reused when the test loop has just written it, and made here otherwise.
analysis-%:
	@for source in $($*_SOURCE); do \
	  [ "$$(cat $(BUILD)/test/$$source.result 2>/dev/null)" = pass ] \
	    || $(MAKE) -s --no-print-directory run-$$source || true; \
	done
	@python3 dv/analysis/$(or $($*_SCRIPT),$*).py $($*_DUMP) >$(BUILD)/test/$*.log 2>&1 \
	  && grep -q '^TEST PASSED' $(BUILD)/test/$*.log \
	  && echo "pass $*" || { echo "FAIL $* (see $(BUILD)/test/$*.log)"; exit 1; }

analysis:
	@pass=0; fail=0; \
	for t in $(ANALYSIS_TESTS); do \
	  if $(MAKE) -s --no-print-directory analysis-$$t; then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# SEEDS OF THE FITS
# Outside make test: every decay and interleaved fit on seeds 1 to 8, each seed in its own
# folder under $(BUILD)/fit-seeds, then a table of the fit figures. It fails when a seed misses
# the bound or when a run or an analysis cannot be read.
FIT_SEEDS ?= 1 2 3 4 5 6 7 8
FIT_JOBS ?= 4
FIT_ANALYSES := fit_decay fit_decay2 fit_irb1 fit_irb2
FIT_RUNS := top_rb1_decay top_rb2_decay top_irb1_extra top_irb2_cz

.PHONY: fit-seeds
fit-seeds:
	@$(MAKE) -s -k --no-print-directory -j$(FIT_JOBS) \
	  $(foreach s,$(FIT_SEEDS),$(foreach t,$(FIT_RUNS),fit-seed-run-$(s)-$(t))) || true
	@for s in $(FIT_SEEDS); do \
	  for a in $(FIT_ANALYSES); do \
	    $(MAKE) -s --no-print-directory BUILD=$(BUILD)/fit-seeds/seed$$s FIT_SEED=$$s fit-seed-analysis-$$a; \
	  done; \
	done
	@python3 dv/analysis/fit_seeds.py $(BUILD)/fit-seeds $(FIT_SEEDS)

# one fit test on one seed: fit-seed-run-SEED-TEST
fit-seed-run-%:
	@$(MAKE) -s --no-print-directory BUILD=$(BUILD)/fit-seeds/seed$(word 1,$(subst -, ,$*)) \
	  FIT_SEED=$(word 1,$(subst -, ,$*)) run-$(word 2,$(subst -, ,$*))

# A failed run is not repeated here, and its analysis log then has no figure.
fit-seed-analysis-%:
	@mkdir -p $(BUILD)/test
	@python3 dv/analysis/$(or $($*_SCRIPT),$*).py $($*_DUMP) >$(BUILD)/test/$*.log 2>&1 || true
