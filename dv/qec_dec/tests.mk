QEC_DEC_ARGS := -f dv/qec_model/qec_model.f -f dv/qec_dec/qec_dec.f

QEC_DEC_TESTS := qec_dec_d3 qec_dec_d5 qec_dec_d7

TESTS += $(QEC_DEC_TESTS)
$(foreach t,$(QEC_DEC_TESTS),$(eval $(t)_TOP := tb_qec_dec))
$(foreach t,$(QEC_DEC_TESTS),$(eval $(t)_DUT := jrb_qec_dec))
$(foreach t,$(QEC_DEC_TESTS),$(eval $(t)_SEED := 1))

qec_dec_d3_ARGS = $(QEC_DEC_ARGS) -GD=3 +BEATS=20000
qec_dec_d5_ARGS = $(QEC_DEC_ARGS) -GD=5 +BEATS=10000
qec_dec_d7_ARGS = $(QEC_DEC_ARGS) -GD=7 +BEATS=3000
