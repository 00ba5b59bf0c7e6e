[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang jrb_pkg.sv jrb_job_if.sv jrb_rcmd_if.sv jrb_shot_if.sv jrb_flush_if.sv jrb_jobend_if.sv jrb_host_jobq.sv jrb_ctrl.sv ctrl_formal.sv --top ctrl_formal
prep -top ctrl_formal

[files]
rtl/jrb_pkg.sv
rtl/jrb_job_if.sv
rtl/jrb_rcmd_if.sv
rtl/jrb_shot_if.sv
rtl/jrb_flush_if.sv
rtl/jrb_jobend_if.sv
rtl/jrb_host_jobq.sv
rtl/jrb_ctrl.sv
dv/formal/ctrl/ctrl_formal.sv
