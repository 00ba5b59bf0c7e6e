EMIT_ARGS := -f rtl/jrb_emit.f rtl/chk/jrb_emit_chk.sv -f dv/model/model.f dv/emit/tb_emit.sv

EMIT_TESTS := emit_late_op emit_flush emit_holdoff_saturation

TESTS += $(EMIT_TESTS)
$(foreach t,$(EMIT_TESTS),$(eval $(t)_TOP := tb_emit))
$(foreach t,$(EMIT_TESTS),$(eval $(t)_DUT := jrb_emit))
$(foreach t,$(EMIT_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(EMIT_TESTS),$(eval $(t)_ARGS = $$(EMIT_ARGS) +TEST=$(patsubst emit_%,%,$(t))))
