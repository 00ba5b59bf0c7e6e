DEMOD_ARGS := -f rtl/jrb_demod.f rtl/chk/jrb_demod_chk.sv -f dv/model/model.f \
  dv/demod/tb_demod.sv

DEMOD_TESTS := demod_accuracy demod_gaps demod_abort demod_weights demod_saturation \
  demod_reset demod_burst

TESTS += $(DEMOD_TESTS)
$(foreach t,$(DEMOD_TESTS),$(eval $(t)_TOP := tb_demod))
$(foreach t,$(DEMOD_TESTS),$(eval $(t)_DUT := jrb_demod))
$(foreach t,$(DEMOD_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(DEMOD_TESTS),$(eval $(t)_ARGS = $$(DEMOD_ARGS) +TEST=$(patsubst demod_%,%,$(t))))
