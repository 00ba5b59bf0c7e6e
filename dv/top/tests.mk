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
  top_rb2_reset top_rb2_abort_random

TESTS += $(RB2_TESTS)
$(foreach t,$(RB2_TESTS),$(eval $(t)_TOP := tb))
$(foreach t,$(RB2_TESTS),$(eval $(t)_DUT := jrb_top))
$(foreach t,$(RB2_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(RB2_TESTS),$(eval $(t)_ARGS = $$(TOP_ARGS) +TEST=$(t) +WATCHDOG=2000000))

# two-qubit RB under abort and reset, and the queue of all four modes
RB2_ABORT_TESTS := top_abort_sweep_rb2 top_reset_sweep_rb2 top_abort_random_rb2
TESTS += $(RB2_ABORT_TESTS) top_mixed_modes
$(foreach t,$(RB2_ABORT_TESTS) top_mixed_modes,$(eval $(t)_TOP := tb))
$(foreach t,$(RB2_ABORT_TESTS) top_mixed_modes,$(eval $(t)_DUT := jrb_top))
$(foreach t,$(RB2_ABORT_TESTS) top_mixed_modes,$(eval $(t)_SEED := 1))
$(foreach t,$(RB2_ABORT_TESTS),$(eval $(t)_ARGS = $$(TOP_ARGS) +TEST=$(t:_rb2=) +TWO_QUBIT \
  +WATCHDOG=8000000))
top_mixed_modes_ARGS = $(TOP_ARGS) +TEST=top_mixed_modes

# dumps read by the scripts in dv/analysis
top_weights_window_ARGS += +DEMOD_DUMP=$(BUILD)/test/top_weights_window.demod
top_rb1_decay_ARGS += +RECORD_DUMP=$(BUILD)/test/top_rb1_decay.records +WATCHDOG=2500000

# TESTBENCH UNDER VERILATOR
# The test tasks become one C++ function of about 17 MB, which gcc takes over ten minutes
# to build at the default -Os, so the model is built at -O0 (about two minutes). Run it as
# $(BUILD)/verilator/Vtb +TEST=name +verilator+error+limit+100 to go past the first $error.
.PHONY: top-verilator
top-verilator:
	verilator --binary --timing --assert -j 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
	  rtl/lint.vlt dv/top/tb.vlt -f dv/top/tb.f --top-module tb -Mdir $(BUILD)/verilator -o Vtb

# LONG RANDOM RUNS
# Outside make test: many seeds of the random abort test with long rounds, the sweeps with
# long sequences and finer reset steps, and on each seed every test that aims an abort, a
# reset or a push at a point of a shot, with the two-qubit variants and the mixed-mode queue.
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

.PHONY: long
long:
	@mkdir -p $(BUILD)/test
	@$(MAKE) -s -k --no-print-directory -j$(JOBS) $(addprefix run-,$(LONG_TESTS)) || true
	@fail=0; for t in $(LONG_TESTS); do \
	  [ "$$(cat $(BUILD)/test/$$t.result 2>/dev/null)" = pass ] || { fail=$$((fail+1)); echo "failed: $$t"; }; \
	done; \
	echo "$$(( $(words $(LONG_TESTS)) - fail )) passed, $$fail failed"; [ $$fail -eq 0 ]
