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
COV_VLT := rtl/lint.vlt rtl/lint_unit.vlt rtl/lint_qec.vlt rtl/chk/lint_chk.vlt dv/top/tb.vlt \
  dv/qec_top/tb.vlt
COV_MAKE := $(MAKE) -s --no-print-directory

# TESTS LEFT OUT
# The RB tests below, and every test of the unit benches below, reach no line, branch or cover
# point that the top-level tests and tb_emit miss, measured as dv/coverage/README.rst states,
# apart from top_rb2_decay, top_irb1_extra and top_irb2_cz, whose coverage runs never finished
# and which are left out unmeasured. The model's self-test and the geometry dump build no
# design file apart from the decoder block's package, whose functions carry no points. The
# decoder block's tests at D = 7 are left out too and run in make test only.
COV_LEFT_OUT_BENCHES := tb_cliff2 tb_cliff2_units tb_demod tb_gen tb_gen2 tb_model \
  tb_model_tables tb_plant tb_rand tb_boundary2q tb_qec_graph tb_qec_dec tb_qec_frame
COV_LEFT_OUT = top_rb1_decay top_rb2_decay top_irb1_extra top_irb2_cz top_rb2_random \
  top_rb2_ilv_one_sided top_adc_gap_phase top_holdoff_after_reset top_rb2_e2e \
  $(foreach t,$(TESTS),$(if $(filter $(COV_LEFT_OUT_BENCHES),$($(t)_TOP)),$(t))) \
  qec_model_selftest qec_geometry_dump
COV_TESTS = $(filter-out $(COV_LEFT_OUT) qec_%_d7,$(TESTS))

# A bench is one top module built with one set of sources, defines and parameters, so a
# testbench run at several distances gives one bench per distance (NAME_COV_BENCH). Every test
# of a bench must list the same sources.
cov_bench = $(or $($(1)_COV_BENCH),$($(1)_TOP))
cov_tests_of = $(foreach t,$(COV_TESTS),$(if $(filter $(1),$(call cov_bench,$(t))),$(t)))
cov_top = $($(firstword $(call cov_tests_of,$(1)))_TOP)
cov_compile_args = $(subst -G ,-G,$(filter-out +%,$($(1)_ARGS)) \
  $(filter +incdir+% +define+%,$($(1)_ARGS)))
cov_run_args = $(subst $(BUILD)/test/,$(COV_DIR)/run/,\
  $(filter-out +incdir+% +define+%,$(filter +%,$($(1)_ARGS))))
COV_BENCHES = $(sort $(foreach t,$(COV_TESTS),$(call cov_bench,$(t))))
cov_same = $(if $(subst x$(1)x,,x$(2)x)$(subst x$(2)x,,x$(1)x),,same)
cov_differ = $(strip $(foreach t,$(call cov_tests_of,$(1)),$(if $(call cov_same,$(call \
  cov_compile_args,$(t)),$(call cov_compile_args,$(firstword $(call cov_tests_of,$(1))))),,$(t))))

# The longest runs go first, then the other top-level tests, whose benches take longest to
# build, then the unit tests.
COV_SLOW := qec_random_mix_d5 qec_random_ops_d5 qec_random_clear_d5 qec_throughput_d5 \
  qec_latency_d5 top_abort_sweep_rb2 top_rb2_abort_random top_rb2_fast_4096
COV_LEAD_BENCHES := tb tb_qec_d5 tb_qec_d3
COV_LEAD_TESTS = $(foreach b,$(COV_LEAD_BENCHES),$(call cov_tests_of,$(b)))
COV_ORDER = $(filter $(COV_SLOW),$(COV_TESTS)) $(filter-out $(COV_SLOW),$(COV_LEAD_TESTS)) \
  $(filter-out $(COV_SLOW) $(COV_LEAD_TESTS),$(COV_TESTS))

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

# Threads of one build: the RB engine's bench takes longest, the unit benches least. A build
# leaves the job server of make -j, which would otherwise let the running tests starve its
# compiles down to one at a time.
cov_build_jobs = $(if $(filter tb,$(1)),$(COV_JOBS),$(if $(filter $(COV_LEAD_BENCHES),$(1)),4,2))

cov-build-%:
	@mkdir -p $(COV_DIR)/obj
	@$(if $(call cov_differ,$*),echo "FAIL coverage build of $*: $(call cov_differ,$*) differ in sources \
	  from $(firstword $(call cov_tests_of,$*))"; exit 1)
	@echo "coverage build $*"
	@env -u MAKEFLAGS -u MFLAGS verilator $(COV_VL_FLAGS) -j $(call cov_build_jobs,$*) $(COV_VLT) \
	  $(call cov_compile_args,$(firstword $(call cov_tests_of,$*))) --top-module $(call cov_top,$*) \
	  -Mdir $(COV_DIR)/obj/$* -o V$(call cov_top,$*) > $(COV_DIR)/obj/$*.log 2>&1 \
	  || { echo "FAIL coverage build of $* (see $(COV_DIR)/obj/$*.log)"; exit 1; }

# one test: exit 0, a pass line and no fail line, as in the simulator
cov-run-%: cov-build-$$(call cov_bench,$$*)
	@mkdir -p $(COV_DIR)/run
	@rm -f $(COV_DIR)/run/$*.result $(COV_DIR)/run/$*.dat
	@{ timeout $(COV_TIMEOUT) $(COV_DIR)/obj/$(call cov_bench,$*)/V$($*_TOP) \
	    +verilator+seed+$(or $($*_SEED),1) +verilator+rand+reset+2 \
	    +verilator+error+limit+1000000 +verilator+coverage+file+$(COV_DIR)/run/$*.dat \
	    $(call cov_run_args,$*) > $(COV_DIR)/run/$*.log 2>&1 \
	  && grep -q '^TEST PASSED' $(COV_DIR)/run/$*.log && ! grep -q '^TEST FAILED' $(COV_DIR)/run/$*.log; } \
	  && { echo pass > $(COV_DIR)/run/$*.result; echo "pass $* (coverage)"; } \
	  || { echo fail > $(COV_DIR)/run/$*.result; echo "FAIL $* in the coverage run (see $(COV_DIR)/run/$*.log)"; exit 1; }

# The data are merged by bench first, so that the report can say in which builds each cover
# point exists, then across benches.
cov-report:
	@rm -rf $(COV_DIR)/bench $(COV_DIR)/merged.dat
	@mkdir -p $(COV_DIR)/bench
	@$(foreach b,$(COV_BENCHES),files="$(wildcard $(patsubst %,$(COV_DIR)/run/%.dat,$(call \
	  cov_tests_of,$(b))))"; [ -z "$$files" ] || verilator_coverage --write $(COV_DIR)/bench/$(b).dat \
	  $$files || exit 1;)
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/bench/*.dat
	@python3 dv/coverage/report.py --data $(COV_DIR)/merged.dat --runs $(COV_DIR)/run \
	  --benches $(COV_DIR)/bench \
	  --tests "$(COV_TESTS)" --known-fail "$(KNOWN_FAIL)" --exclusions dv/coverage/exclusions.txt \
	  --points "$(wildcard dv/coverage/points_*.txt)" --out $(COV_DIR)/report.txt
