rtl/jrb_cliff2_pkg.sv
rtl/jrb_cliff2_to_tab.sv
rtl/jrb_cliff2_to_idx.sv
rtl/jrb_cliff2_mul.sv
rtl/jrb_cliff2_inv.sv
rtl/jrb_cliff2_lane.sv
rtl/jrb_cliff2.sv
rtl/chk/jrb_cliff2_chk.sv
dv/gen/tb_gen2.sv
