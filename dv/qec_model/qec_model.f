dv/qec_model/jrb_qec_model_dpi.sv
dv/qec_model/jrb_qec_geom.c
dv/qec_model/jrb_qec_decode.c
dv/qec_model/jrb_qec_block.c
dv/qec_model/jrb_qec_model_dpi.c
