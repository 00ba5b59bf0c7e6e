# Script checks on dumps written by top-level tests: make analysis, or make analysis-NAME.
ANALYSIS_TESTS := fit_decay demod_check

fit_decay_SOURCE := top_rb1_decay
fit_decay_DUMP = $(BUILD)/test/top_rb1_decay.records
demod_check_SOURCE := top_weights_window
demod_check_DUMP = $(BUILD)/test/top_weights_window.demod

.PHONY: analysis

# The dump is reused when the test loop has just written it, and made here otherwise.
analysis-%:
	@[ "$$(cat $(BUILD)/test/$($*_SOURCE).result 2>/dev/null)" = pass ] \
	  || $(MAKE) -s --no-print-directory run-$($*_SOURCE) || true
	@python3 dv/analysis/$*.py $($*_DUMP) >$(BUILD)/test/$*.log 2>&1 \
	  && grep -q '^TEST PASSED' $(BUILD)/test/$*.log \
	  && echo "pass $*" || { echo "FAIL $* (see $(BUILD)/test/$*.log)"; exit 1; }

analysis:
	@pass=0; fail=0; \
	for t in $(ANALYSIS_TESTS); do \
	  if $(MAKE) -s --no-print-directory analysis-$$t; then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
