rtl/jrb_pkg.sv
rtl/jrb_rcmd_if.sv
rtl/jrb_flush_if.sv
rtl/jrb_idx_if.sv
rtl/jrb_cliff_if.sv
rtl/jrb_cliff1_tables_pkg.sv
rtl/jrb_rand_seed.sv
rtl/jrb_rand_fifo.sv
rtl/jrb_rand_lane.sv
rtl/jrb_rand.sv
rtl/jrb_cliff1_group.sv
rtl/jrb_cliff1.sv
rtl/chk/jrb_rand_chk.sv
rtl/chk/jrb_cliff1_chk.sv
dv/gen/jrb_gen_pkg.sv
dv/gen/tb_gen.sv
dv/gen/tb_rand.sv
