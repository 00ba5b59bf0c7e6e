QEC_FRAME_ARGS := rtl/jrb_qec_pkg.sv rtl/jrb_qec_corr_if.sv rtl/jrb_qec_flip_if.sv \
  rtl/jrb_qec_ctl_if.sv rtl/jrb_qec_frame_opq.sv rtl/jrb_qec_frame.sv rtl/jrb_qec_meas.sv \
  rtl/chk/jrb_qec_frame_chk.sv rtl/chk/jrb_qec_meas_chk.sv rtl/chk/jrb_qec_frame_bind.sv rtl/chk/jrb_qec_meas_bind.sv \
  dv/qec_frame/tb_qec_frame.sv

QEC_FRAME_TESTS := qec_frame_smoke qec_meas_smoke

TESTS += $(QEC_FRAME_TESTS)
$(foreach t,$(QEC_FRAME_TESTS),$(eval $(t)_TOP := tb_qec_frame))
qec_frame_smoke_DUT := jrb_qec_frame
qec_meas_smoke_DUT := jrb_qec_meas
$(foreach t,$(QEC_FRAME_TESTS),$(eval $(t)_SEED := 1))
$(foreach t,$(QEC_FRAME_TESTS),$(eval $(t)_ARGS = $$(QEC_FRAME_ARGS) +TEST=$(patsubst qec_%,%,$(t))))
