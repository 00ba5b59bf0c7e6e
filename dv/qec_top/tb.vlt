`verilator_config

// The frame checker compares each frontier with its value of the cycle before through the
// package's round_before, which only computes, so the repeated evaluation that Verilator warns
// of in an assertion changes nothing.
lint_off -rule SIDEEFFECT -file "*rtl/chk/jrb_qec_frame_chk.sv"
