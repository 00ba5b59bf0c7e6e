# Times in ps, as in the ASAP7 libraries.

# CLOCK
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGET
# The block sits beside the control ASIC's own registers on the same clock, so
# a port gets 30% of the period for the logic outside it. The minimum of 50 ps
# is the clock-to-output delay of the nearest flop outside, which the hold
# check must not rely on being longer.
set input_max [expr {0.3 * $clock_period}]
set input_min 50
set output_max [expr {0.3 * $clock_period}]
set output_min 50

# REGISTER PORT
# A write takes effect at the end of its later handshake and a read samples
# its address in the AR cycle, so the address, data and strobes reach
# register enables and the read mux within the cycle.
set axil_inputs [get_ports {s_axil_awvalid s_axil_awaddr* s_axil_awprot* s_axil_wvalid \
  s_axil_wdata* s_axil_wstrb* s_axil_bready s_axil_arvalid s_axil_araddr* s_axil_arprot* \
  s_axil_rready}]
set_input_delay -max $input_max -clock clk $axil_inputs
set_input_delay -min $input_min -clock clk $axil_inputs

# STREAM INPUTS
# The syndrome, op and outcome beats enter their first register stage in the
# handshake cycle, and the output streams' TREADY gates the output registers.
set stream_inputs [get_ports {s_axis_syn_tvalid s_axis_syn_tdata* s_axis_syn_tuser* \
  s_axis_op_tvalid s_axis_op_tdata* m_axis_op_tready s_axis_meas_tvalid s_axis_meas_tdata* \
  m_axis_meas_tready}]
set_input_delay -max $input_max -clock clk $stream_inputs
set_input_delay -min $input_min -clock clk $stream_inputs

# OUTPUTS
# Outputs come from registers, behind the reset gating of the ready and valid
# outputs. The stream TREADYs are formed from queue state and the clear pulse,
# and the syndrome TREADY from both decoders' ready.
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# RESET
# rst_n comes from a synchronizer flop in the clk domain. It is a synchronous
# reset and is timed like data to the register data pins and through the
# gating of the ready and valid outputs. Before placement its net is
# unbuffered, so its delay is only estimated until the router's repair step
# builds the buffer tree.
set_input_delay -max $input_max -clock clk [get_ports rst_n]
set_input_delay -min $input_min -clock clk [get_ports rst_n]
