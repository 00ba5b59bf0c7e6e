TOP_ARGS := -f dv/top/tb.f

TOP_TESTS := top_rb1_e2e top_slverr top_len_edges top_ilv_identity top_back_to_back \
  top_abort top_abort_idle top_weights top_reset top_res_hold top_adc_stop top_assign \
  top_feedback top_straddle \
  top_rb1_noise \
  top_adc_gap_phase top_abort_full_fifo top_stall_reset_beat top_holdoff_after_reset top_reserve_room \
  top_irb_x90 top_irb_4096 top_weights_window top_rb1_decay \
  top_abort_long_readout top_abort_sweep top_reset_sweep top_abort_random top_ro_windows \
  top_edges top_rejection_boundary top_refill_start \
  top_regs_readback top_axil_overlap

TESTS += $(TOP_TESTS)
$(foreach t,$(TOP_TESTS),$(eval $(t)_TOP := tb))
$(foreach t,$(TOP_TESTS),$(eval $(t)_DUT := jrb_top))
$(foreach t,$(TOP_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(TOP_TESTS),$(eval $(t)_ARGS = $$(TOP_ARGS) +TEST=$(t)))

# two-qubit RB
RB2_TESTS := top_rb2_e2e top_rb2_cross top_rb2_ilv_identity top_rb2_ilv_cz \
  top_rb2_rejection_boundary top_rb2_backpressure top_rb2_active_reset top_rb2_noise_free \
  top_rb2_mixed top_rb2_abort top_rb2_fast_4096 top_rb2_random top_rb2_ilv_one_sided \
  top_rb2_reset top_rb2_abort_random top_rb2_res_hold

TESTS += $(RB2_TESTS)
$(foreach t,$(RB2_TESTS),$(eval $(t)_TOP := tb))
$(foreach t,$(RB2_TESTS),$(eval $(t)_DUT := jrb_top))
$(foreach t,$(RB2_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(RB2_TESTS),$(eval $(t)_ARGS = $$(TOP_ARGS) +TEST=$(t) +WATCHDOG=2000000))

# assignment banks
TESTS += top_assign_banks
top_assign_banks_TOP := tb
top_assign_banks_DUT := jrb_top
top_assign_banks_SEED := 1
top_assign_banks_ARGS = $(TOP_ARGS) +TEST=top_assign_banks

# two-qubit RB under abort and reset, and the queue of all four modes
RB2_ABORT_TESTS := top_abort_sweep_rb2 top_reset_sweep_rb2 top_abort_random_rb2
TESTS += $(RB2_ABORT_TESTS) top_mixed_modes
$(foreach t,$(RB2_ABORT_TESTS) top_mixed_modes,$(eval $(t)_TOP := tb))
$(foreach t,$(RB2_ABORT_TESTS) top_mixed_modes,$(eval $(t)_DUT := jrb_top))
$(foreach t,$(RB2_ABORT_TESTS) top_mixed_modes,$(eval $(t)_SEED := 1))
$(foreach t,$(RB2_ABORT_TESTS),$(eval $(t)_ARGS = $$(TOP_ARGS) +TEST=$(t:_rb2=) +TWO_QUBIT \
  +WATCHDOG=8000000))
top_mixed_modes_ARGS = $(TOP_ARGS) +TEST=top_mixed_modes

# points of the test plan that no other test aims at
PLAN_TESTS := top_plan_mode_pairs top_plan_rb2_cz_stall top_plan_assign_third \
  top_plan_reset_modes top_plan_refusals top_plan_records top_plan_saturation top_plan_fifo_full
TESTS += $(PLAN_TESTS)
$(foreach t,$(PLAN_TESTS),$(eval $(t)_TOP := tb))
$(foreach t,$(PLAN_TESTS),$(eval $(t)_DUT := jrb_top))
$(foreach t,$(PLAN_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(PLAN_TESTS),$(eval $(t)_ARGS = $$(TOP_ARGS) +TEST=$(t) +WATCHDOG=2000000))

# requests aimed at each other on one address or resource, and the exact access latencies
MEET_TESTS := top_meet_latency top_meet_weights top_meet_push_read top_meet_window \
  top_meet_reset_weights top_meet_regs top_meet_idle_edge top_meet_status \
  top_meet_busy_lag top_meet_abort_unwinding top_meet_counter_lag top_meet_abort_first_beat \
  top_meet_push_retire top_meet_refill_limits top_meet_adc_lag
TESTS += $(MEET_TESTS)
$(foreach t,$(MEET_TESTS),$(eval $(t)_TOP := tb))
$(foreach t,$(MEET_TESTS),$(eval $(t)_DUT := jrb_top))
$(foreach t,$(MEET_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(MEET_TESTS),$(eval $(t)_ARGS = $$(TOP_ARGS) +TEST=$(t)))

# dumps read by the scripts in dv/analysis
top_weights_window_ARGS += +DEMOD_DUMP=$(BUILD)/test/top_weights_window.demod
top_rb1_decay_ARGS += +RECORD_DUMP=$(BUILD)/test/top_rb1_decay.records +WATCHDOG=2500000

# TESTBENCH UNDER VERILATOR
# Outside make test. make top-verilator builds the testbench at Verilator's default
# optimization, make vl-run-NAME runs one test of this testbench in it, make vl-compare-NAME
# runs the test in both simulators and fails when the verdicts differ, and make vl-test does
# that for every test of this testbench and of the decoder block's top-level testbench in the
# make test list. The design starts from a random state in both, and Verilator also
# randomizes the testbench's own 4-state variables.
VL_DIR := $(BUILD)/verilator
VL_BIN := $(VL_DIR)/Vtb
VL_JOBS ?= 4
VL_FILES ?= -f dv/top/tb.f
VL_TESTS = $(foreach t,$(TESTS),$(if $(filter tb tb_qec,$($(t)_TOP)),$(t)))
vl_bin = $(or $($(1)_VL_BIN),$(VL_BIN))
VL_RUN_ARGS = +verilator+seed+$(or $($*_SEED),1) +verilator+rand+reset+2 \
  +verilator+error+limit+1000000 \
  $(subst $(BUILD)/test/,$(BUILD)/vl/,$(filter-out +incdir+% +define+%,$(filter +%,$($*_ARGS))))

.PHONY: top-verilator vl-test
top-verilator:
	verilator --binary --timing --assert -j $(VL_JOBS) --x-assign unique --x-initial unique \
	  rtl/lint.vlt dv/top/tb.vlt $(VL_FILES) --top-module tb -Mdir $(VL_DIR) -o Vtb

# one test under Verilator: make vl-run-NAME
vl-run-%:
	@mkdir -p $(BUILD)/vl
	@rm -f $(BUILD)/vl/$*.result
	@[ -x $(call vl_bin,$*) ] || { echo "FAIL $* ($(call vl_bin,$*) missing, run make top-verilator \
	  or qec-verilator)"; exit 1; }
	@{ timeout 1200 $(call vl_bin,$*) $(VL_RUN_ARGS) > $(BUILD)/vl/$*.log 2>&1 \
	  && grep -q '^TEST PASSED' $(BUILD)/vl/$*.log && ! grep -q '^TEST FAILED' $(BUILD)/vl/$*.log; } \
	  && { echo pass > $(BUILD)/vl/$*.result; echo "pass $* (Verilator)"; } \
	  || { echo fail > $(BUILD)/vl/$*.result; echo "FAIL $* under Verilator (see $(BUILD)/vl/$*.log)"; exit 1; }

# one test in both simulators, failing when the verdicts differ: make vl-compare-NAME
vl-compare-%:
	@$(MAKE) -s --no-print-directory run-$* || true
	@$(MAKE) -s --no-print-directory vl-run-$* || true
	@sim=$$(cat $(BUILD)/test/$*.result 2>/dev/null); vl=$$(cat $(BUILD)/vl/$*.result 2>/dev/null); \
	  [ -n "$$sim" ] && [ "$$sim" = "$$vl" ] \
	  || { echo "DIFFER $*: simulator $${sim:-none}, Verilator $${vl:-none}"; exit 1; }

vl-test: top-verilator qec-verilator
	@$(MAKE) -s -k --no-print-directory -j$(JOBS) $(addprefix vl-compare-,$(VL_TESTS)) || true
	@both=0; failed=0; known=0; differ=0; \
	for t in $(VL_TESTS); do \
	  sim=$$(cat $(BUILD)/test/$$t.result 2>/dev/null); vl=$$(cat $(BUILD)/vl/$$t.result 2>/dev/null); \
	  if [ -z "$$sim" ] || [ "$$sim" != "$$vl" ]; then differ=$$((differ+1)); \
	    echo "differs: $$t (simulator $${sim:-none}, Verilator $${vl:-none})"; \
	  elif [ "$$sim" = pass ]; then both=$$((both+1)); \
	  elif [[ " $(KNOWN_FAIL) " == *" $$t "* ]]; then known=$$((known+1)); echo "known issue: $$t"; \
	  else failed=$$((failed+1)); echo "failed in both: $$t"; fi; \
	done; \
	echo "$$both passed in both, $$failed failed in both, $$known known failing, $$differ differ"; \
	[ $$both -gt 0 ] && [ $$differ -eq 0 ] && [ $$failed -eq 0 ]

# LONG RANDOM RUNS
# Outside make test: many seeds of the random abort test with long rounds, the sweeps with
# long sequences and finer reset steps, and on each seed every test that aims an abort, a
# reset or a push at a point of a shot, with the two-qubit variants and the mixed-mode queue.
# make long-qec runs the decoder block's part alone.
LONG_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16
AIMED_TESTS := top_abort top_adc_stop top_abort_long_readout top_refill_start top_edges \
  top_straddle top_abort_sweep top_reset_sweep top_mixed_modes top_abort_sweep_rb2 \
  top_reset_sweep_rb2 top_abort_random_rb2
LONG_TESTS := $(foreach s,$(LONG_SEEDS),top_abort_random_s$(s)) top_abort_sweep_long \
  top_reset_sweep_long $(foreach t,$(AIMED_TESTS),$(foreach s,$(LONG_SEEDS),$(t)_s$(s)))
$(foreach t,$(AIMED_TESTS),$(foreach s,$(LONG_SEEDS),$(eval $(t)_s$(s)_SEED := $(s))))
$(foreach t,$(AIMED_TESTS),$(foreach s,$(LONG_SEEDS),$(eval $(t)_s$(s)_ARGS = $$($(t)_ARGS) \
  +SEED=$(s))))

$(foreach t,$(LONG_TESTS),$(eval $(t)_TOP := tb))
$(foreach t,$(LONG_TESTS),$(eval $(t)_DUT := jrb_top))
$(foreach s,$(LONG_SEEDS),$(eval top_abort_random_s$(s)_SEED := $(s)))
$(foreach s,$(LONG_SEEDS),$(eval top_abort_random_s$(s)_ARGS = $$(TOP_ARGS) +TEST=top_abort_random \
  +SEED=$(s) +ROUNDS=150 +WATCHDOG=20000000))
top_abort_sweep_long_SEED := 2
top_abort_sweep_long_ARGS = $(TOP_ARGS) +TEST=top_abort_sweep +LONG_SEQUENCES +SPAN=1400 \
  +WATCHDOG=20000000
top_reset_sweep_long_SEED := 3
top_reset_sweep_long_ARGS = $(TOP_ARGS) +TEST=top_reset_sweep +SPAN=240 +STEP=2 +WATCHDOG=20000000

# The decoder block's random stress tests on seeds 1 to 40 at D = 3 and 5, named
# TEST_dD_sSEED, and the same mix at D = 7 on seed 1.
LONG_QEC_SEEDS := $(shell seq 1 40)
LONG_QEC_TESTS := qec_random_mix_d7 $(foreach t,$(QEC_RANDOM_TESTS),$(foreach d,3 5,$(foreach \
  s,$(LONG_QEC_SEEDS),$(t)_d$(d)_s$(s))))

# long_test NAME D TEST SEED
define long_test
$(1)_TOP := tb_qec
$(1)_DUT := jrb_qec
$(1)_SEED := $(4)
$(1)_ARGS = $$(QEC_TOP_ARGS) +define+QEC_D=$(2) +TEST=$(3)
endef

$(eval $(call long_test,qec_random_mix_d7,7,qec_random_mix,1))
$(foreach t,$(QEC_RANDOM_TESTS),$(foreach d,3 5,$(foreach s,$(LONG_QEC_SEEDS),$(eval $(call \
  long_test,$(t)_d$(d)_s$(s),$(d),$(t),$(s))))))

# runs a list and fails on any test that did not pass: $(call long_run,LIST)
define long_run
@mkdir -p $(BUILD)/test
@$(MAKE) -s -k --no-print-directory -j$(JOBS) $(addprefix run-,$(1)) || true
@fail=0; for t in $(1); do \
  [ "$$(cat $(BUILD)/test/$$t.result 2>/dev/null)" = pass ] || { fail=$$((fail+1)); echo "failed: $$t"; }; \
done; \
echo "$$(( $(words $(1)) - fail )) passed, $$fail failed"; [ $$fail -eq 0 ]
endef

.PHONY: long long-qec
long:
	$(call long_run,$(LONG_TESTS) $(LONG_QEC_TESTS))

long-qec:
	$(call long_run,$(LONG_QEC_TESTS))

# DECAY AND INTERLEAVED-RB FITS
FIT_TESTS := top_rb2_decay top_irb1_extra top_irb2_cz
TESTS += $(FIT_TESTS)
$(foreach t,$(FIT_TESTS),$(eval $(t)_TOP := tb))
$(foreach t,$(FIT_TESTS),$(eval $(t)_DUT := jrb_top))
$(foreach t,$(FIT_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(FIT_TESTS),$(eval $(t)_ARGS = $$(TOP_ARGS) +TEST=$(t) \
  +RECORD_DUMP=$$(BUILD)/test/$(t).records +WATCHDOG=40000000))

# FIT_SEED runs the fits on another seed of the plant, the jobs and the initial state (make
# fit-seeds)
ifdef FIT_SEED
$(foreach t,top_rb1_decay $(FIT_TESTS),$(eval $(t)_SEED := $(FIT_SEED)))
$(foreach t,top_rb1_decay $(FIT_TESTS),$(eval $(t)_ARGS += +SEED=$(FIT_SEED)))
endif

# COVERAGE CLOSURE
COV_TOP_TESTS := top_cov_strobes top_cov_weight_overlap
TESTS += $(COV_TOP_TESTS)
$(foreach t,$(COV_TOP_TESTS),$(eval $(t)_TOP := tb))
$(foreach t,$(COV_TOP_TESTS),$(eval $(t)_DUT := jrb_top))
$(foreach t,$(COV_TOP_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(COV_TOP_TESTS),$(eval $(t)_ARGS = $$(TOP_ARGS) +TEST=$(t)))
