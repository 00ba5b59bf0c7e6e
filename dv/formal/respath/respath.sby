[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang jrb_pkg.sv jrb_state_if.sv jrb_jobend_if.sv jrb_rec_if.sv jrb_res_if.sv jrb_status_if.sv jrb_stats.sv jrb_host_resq.sv respath_formal.sv --top respath_formal
prep -top respath_formal
memory_map
cutpoint w:u_stats.matrix w:u_stats.matrix_missed w:u_stats.survived w:u_stats.failed w:u_stats.missed w:u_stats.missed_readouts

[files]
rtl/jrb_pkg.sv
rtl/jrb_state_if.sv
rtl/jrb_jobend_if.sv
rtl/jrb_rec_if.sv
rtl/jrb_res_if.sv
rtl/jrb_status_if.sv
rtl/jrb_stats.sv
rtl/jrb_host_resq.sv
dv/formal/respath/respath_formal.sv
