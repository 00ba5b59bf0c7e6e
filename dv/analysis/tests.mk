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
