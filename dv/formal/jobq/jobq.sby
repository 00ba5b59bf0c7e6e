[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang jrb_pkg.sv jrb_job_if.sv jrb_host_jobq.sv jobq_formal.sv --top jobq_formal
prep -top jobq_formal

[files]
rtl/jrb_pkg.sv
rtl/jrb_job_if.sv
rtl/jrb_host_jobq.sv
dv/formal/jobq/jobq_formal.sv
