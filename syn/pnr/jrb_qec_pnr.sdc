# Times in ps, as in the ASAP7 libraries. One file for every unit run of the
# decoder block: the port groups below are found by name, and a group that a
# unit lacks is empty.

# CLOCK
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# PORT GROUPS
set reset_port [get_ports rst_n]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set gated_outputs [get_ports -quiet {
  s_axil_awready s_axil_wready s_axil_arready s_axil_bvalid s_axil_rvalid irq
  s_axis_syn_tready s_axis_op_tready m_axis_op_tvalid s_axis_meas_tready m_axis_meas_tvalid
  ctl_stall* corr_x_ready corr_z_ready
}]
set data_outputs [delete_from_list [all_outputs] $gated_outputs]

# DATA INPUTS
# Max 900 ps: the launching register outside the unit (a neighbouring unit of
# the block, or the control ASIC's logic on the block's streams and register
# port) spends up to 0.3 of the period on its clock-to-output time, its last
# gates and the wire. The synthesis of the whole block uses the same budget.
set_input_delay -max 900 -clock clk $data_inputs
# Min 50 ps: a register's clock-to-output time at the fast corner with no
# logic and no wire in front of the port. No clock latency of the launching
# register is credited, which is the safe side for hold.
set_input_delay -min 50 -clock clk $data_inputs

# DATA OUTPUTS
# Max 900 ps: the wire and the first gates of the receiving side take up to
# 0.3 of the period before its register, as for the inputs.
set_output_delay -max 900 -clock clk $data_outputs
# Min 50 ps: the receiving register's hold time at the fast corner is covered
# by its wire, so the port may change 50 ps ahead of the ideal edge.
set_output_delay -min 50 -clock clk $data_outputs

# RESET
# rst_n is a synchronous reset from a synchronizer flop on clk. It keeps the
# data budget of the inputs above, as in the synthesis of the whole block,
# and is timed like data to every register with a reset. The buffer tree
# that layout builds to the registers has the rest of the period.
set_input_delay -max 900 -clock clk $reset_port
set_input_delay -min 50 -clock clk $reset_port

# RESET-GATED OUTPUTS
# The AXI and stream ready and valid outputs, irq, the front end's stall
# levels and the frame unit's correction readies are ANDed with rst_n, so no
# transfer is offered during reset. From rst_n such a path crosses the unit in
# one cycle: 900 ps in and 900 ps out leave 1200 ps for the reset buffer tree
# and the gate. Min 50 ps as for the data outputs.
if {[llength $gated_outputs] > 0} {
  set_output_delay -max 900 -clock clk $gated_outputs
  set_output_delay -min 50 -clock clk $gated_outputs
}

# TIMING EXCEPTIONS
# none
