CLIFF2_UNIT_ARGS := -f rtl/jrb_cliff2.f rtl/jrb_cliff2_tables_pkg.sv -f dv/model/model.f \
  dv/cliff2/tb_cliff2_units.sv

CLIFF2_UNIT_TESTS := cliff2_conv cliff2_alg cliff2_tables

TESTS += $(CLIFF2_UNIT_TESTS)
$(foreach t,$(CLIFF2_UNIT_TESTS),$(eval $(t)_TOP := tb_cliff2_units))
$(foreach t,$(CLIFF2_UNIT_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(CLIFF2_UNIT_TESTS),$(eval $(t)_ARGS = $$(CLIFF2_UNIT_ARGS) +TEST=$(patsubst cliff2_%,%,$(t))))

CLIFF2_ARGS := -f rtl/jrb_cliff2.f rtl/chk/jrb_cliff2_chk.sv -f dv/model/model.f dv/cliff2/tb_cliff2.sv

CLIFF2_TESTS := cliff2_seq cliff2_rate cliff2_flush cliff2_reset

TESTS += $(CLIFF2_TESTS)
$(foreach t,$(CLIFF2_TESTS),$(eval $(t)_TOP := tb_cliff2))
$(foreach t,$(CLIFF2_TESTS),$(eval $(t)_DUT := jrb_cliff2))
$(foreach t,$(CLIFF2_TESTS),$(eval $(t)_ARGS = $$(CLIFF2_ARGS) +TEST=$(patsubst cliff2_%,%,$(t))))
cliff2_seq_SEED := 11
cliff2_rate_SEED := 12
cliff2_flush_SEED := 13
cliff2_reset_SEED := 14
