TOP_ARGS := -f dv/top/tb.f

TOP_TESTS := top_rb1_e2e top_slverr top_len_edges top_ilv_identity top_back_to_back \
  top_abort top_abort_idle top_weights top_reset top_res_hold top_adc_stop top_assign \
  top_feedback top_straddle \
  top_rb1_noise

TESTS += $(TOP_TESTS)
$(foreach t,$(TOP_TESTS),$(eval $(t)_TOP := tb))
$(foreach t,$(TOP_TESTS),$(eval $(t)_DUT := jrb_top))
$(foreach t,$(TOP_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(TOP_TESTS),$(eval $(t)_ARGS = $$(TOP_ARGS) +TEST=$(t)))
