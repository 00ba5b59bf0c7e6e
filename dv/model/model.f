dv/model/jrb_model_dpi.sv
dv/model/jrb_cliff.c
dv/model/jrb_prng.c
dv/model/jrb_readout.c
dv/model/jrb_job.c
dv/model/jrb_selftest.c
