TOP_ARGS := -f dv/top/tb.f

TOP_TESTS := top_rb1_e2e top_slverr top_len_edges top_ilv_identity top_back_to_back \
  top_abort top_abort_idle top_weights top_reset top_res_hold top_adc_stop top_assign \
  top_feedback top_straddle \
  top_rb1_noise \
  top_adc_gap_phase top_abort_full_fifo top_stall_reset_beat top_holdoff_after_reset top_reserve_room \
  top_irb_x90 top_irb_4096 top_weights_window top_rb1_decay

TESTS += $(TOP_TESTS)
$(foreach t,$(TOP_TESTS),$(eval $(t)_TOP := tb))
$(foreach t,$(TOP_TESTS),$(eval $(t)_DUT := jrb_top))
$(foreach t,$(TOP_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(TOP_TESTS),$(eval $(t)_ARGS = $$(TOP_ARGS) +TEST=$(t)))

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
