[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang jrb_pkg.sv jrb_res_if.sv jrb_rec_if.sv jrb_host_resq.sv resq_formal.sv --top resq_formal
prep -top resq_formal

[files]
rtl/jrb_pkg.sv
rtl/jrb_res_if.sv
rtl/jrb_rec_if.sv
rtl/jrb_host_resq.sv
dv/formal/resq/resq_formal.sv
