# LINE AND BRANCH COVERAGE
# make coverage builds every testbench of the test list in Verilator with line, branch and
# user coverage, runs each test of the list on its own seed and plusargs, merges the data and
# writes the report. make cov-run-NAME runs one test (after its bench is built). The
# simulator's results in $(BUILD)/test are never read or written here.
COV_DIR := $(BUILD)/coverage
COV_JOBS ?= $(JOBS)
# The longest runs take about eleven minutes alone and half an hour on a loaded machine.
COV_TIMEOUT ?= 3600
COV_VL_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
  --coverage-line --coverage-user -Wno-fatal
COV_VLT := rtl/lint.vlt rtl/lint_unit.vlt rtl/chk/lint_chk.vlt dv/top/tb.vlt
COV_MAKE := $(MAKE) -s --no-print-directory

# The decoder block's tests stay out of coverage until the block is closed.
COV_TESTS = $(filter-out qec_%,$(TESTS))

# one bench per top module; every test of a bench must list the same sources
cov_tests_of = $(foreach t,$(COV_TESTS),$(if $(filter $(1),$($(t)_TOP)),$(t)))
cov_compile_args = $(filter-out +%,$($(1)_ARGS)) $(filter +incdir+% +define+%,$($(1)_ARGS))
cov_run_args = $(subst $(BUILD)/test/,$(COV_DIR)/run/,\
  $(filter-out +incdir+% +define+%,$(filter +%,$($(1)_ARGS))))
COV_BENCHES = $(sort $(foreach t,$(COV_TESTS),$($(t)_TOP)))
cov_same = $(if $(subst x$(1)x,,x$(2)x)$(subst x$(2)x,,x$(1)x),,same)
cov_differ = $(strip $(foreach t,$(call cov_tests_of,$(1)),$(if $(call cov_same,$(call \
  cov_compile_args,$(t)),$(call cov_compile_args,$(firstword $(call cov_tests_of,$(1))))),,$(t))))

# The runs of about ten minutes go first, then the other top-level tests, whose bench takes
# longest to build, then the unit tests.
COV_SLOW := top_rb2_decay top_irb1_extra top_irb2_cz top_rb1_decay top_rb2_random
COV_ORDER = $(filter $(COV_SLOW),$(COV_TESTS)) $(filter-out $(COV_SLOW),$(call cov_tests_of,tb)) \
  $(filter-out $(call cov_tests_of,tb),$(COV_TESTS))

# Prerequisites are expanded a second time because this file is read before the test lists
# of the other folders.
.SECONDEXPANSION:
.PHONY: coverage cov-build cov-report
coverage:
	@rm -rf $(COV_DIR)/run $(COV_DIR)/merged.dat
	@mkdir -p $(COV_DIR)/run
	@start=$$(date +%s); \
	$(COV_MAKE) -k -j$(COV_JOBS) $(addprefix cov-run-,$(COV_ORDER)) || true; \
	echo "coverage runs took $$(( $$(date +%s) - start )) s"
	@$(COV_MAKE) cov-report

cov-build: $$(addprefix cov-build-,$$(COV_BENCHES))

cov-build-%:
	@mkdir -p $(COV_DIR)/obj
	@$(if $(call cov_differ,$*),echo "FAIL coverage build of $*: $(call cov_differ,$*) differ in sources \
	  from $(firstword $(call cov_tests_of,$*))"; exit 1)
	@echo "coverage build $*"
	@verilator $(COV_VL_FLAGS) -j $(if $(filter tb,$*),$(COV_JOBS),2) $(COV_VLT) \
	  $(call cov_compile_args,$(firstword $(call cov_tests_of,$*))) --top-module $* \
	  -Mdir $(COV_DIR)/obj/$* -o V$* > $(COV_DIR)/obj/$*.log 2>&1 \
	  || { echo "FAIL coverage build of $* (see $(COV_DIR)/obj/$*.log)"; exit 1; }

# one test: exit 0, a pass line and no fail line, as in the simulator
cov-run-%: cov-build-$$($$*_TOP)
	@mkdir -p $(COV_DIR)/run
	@rm -f $(COV_DIR)/run/$*.result $(COV_DIR)/run/$*.dat
	@{ timeout $(COV_TIMEOUT) $(COV_DIR)/obj/$($*_TOP)/V$($*_TOP) \
	    +verilator+seed+$(or $($*_SEED),1) +verilator+rand+reset+2 \
	    +verilator+error+limit+1000000 +verilator+coverage+file+$(COV_DIR)/run/$*.dat \
	    $(call cov_run_args,$*) > $(COV_DIR)/run/$*.log 2>&1 \
	  && grep -q '^TEST PASSED' $(COV_DIR)/run/$*.log && ! grep -q '^TEST FAILED' $(COV_DIR)/run/$*.log; } \
	  && { echo pass > $(COV_DIR)/run/$*.result; echo "pass $* (coverage)"; } \
	  || { echo fail > $(COV_DIR)/run/$*.result; echo "FAIL $* in the coverage run (see $(COV_DIR)/run/$*.log)"; exit 1; }

cov-report:
	@verilator_coverage --write $(COV_DIR)/merged.dat $(wildcard $(COV_DIR)/run/*.dat)
	@python3 dv/coverage/report.py --data $(COV_DIR)/merged.dat --runs $(COV_DIR)/run \
	  --tests "$(COV_TESTS)" --known-fail "$(KNOWN_FAIL)" --exclusions dv/coverage/exclusions.txt \
	  --points "$(wildcard dv/coverage/points_*.txt)" --out $(COV_DIR)/report.txt
