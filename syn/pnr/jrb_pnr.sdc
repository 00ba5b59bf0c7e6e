# Times in ps, as in the ASAP7 libraries. One file for every unit run: the
# port groups below are found by name, and a group that a unit lacks is empty.

# CLOCK
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# PORT GROUPS
set reset_port [get_ports rst_n]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set gated_outputs [get_ports -quiet {
  s_axil_awready s_axil_wready s_axil_arready s_axil_bvalid s_axil_rvalid
  m_axis_res_tvalid m_axis_awg_tvalid
}]
set data_outputs [delete_from_list [all_outputs] $gated_outputs]

# DATA INPUTS
# Max 900 ps: a register of the neighbouring unit (or of the system bus)
# with up to 0.3 of the period spent on its clock-to-output path, its last
# gates and the wire across the chip. This is the budget that the whole
# design is synthesized with, so a unit's side of the path keeps 0.7.
set_input_delay -max 900 -clock clk $data_inputs
# Min 50 ps: the earliest change is a register's clock-to-output time at the
# fast corner with no logic and no wire. The launching register's own clock
# latency is not credited, which errs on the side of hold.
set_input_delay -min 50 -clock clk $data_inputs

# DATA OUTPUTS
# Max 900 ps: the receiving unit spends up to 0.3 of the period on the wire
# and its first gates before its register, as for the inputs above.
set_output_delay -max 900 -clock clk $data_outputs
# Min 50 ps: the receiving register's hold time at the fast corner is under
# the wire delay to it, so a change at the port may come 50 ps ahead of the
# ideal edge. Every output leaves a register or a gate behind one, which is
# later than that after the clock tree.
set_output_delay -min 50 -clock clk $data_outputs

# RESET
# rst_n is a synchronous reset from a synchronizer flop in the clk domain. It
# keeps the data budget of the inputs above, as in the synthesis of the whole
# design, and is timed like data to every register with a reset and through
# the handshake gating to the outputs below. The buffer tree that layout
# builds to the registers has the rest of the period.
set_input_delay -max 900 -clock clk $reset_port
set_input_delay -min 50 -clock clk $reset_port

# RESET-GATED READY AND VALID OUTPUTS
# The AXI ready and valid outputs and the stream valid outputs are gated by
# rst_n so that no transfer is offered during reset. Their path from rst_n
# crosses the block in one cycle: 900 ps in (above), 900 ps out (the system
# bus's register and its wire, as for the data outputs), which leaves 1200 ps
# for the reset buffer tree and the gate. Min 50 ps as for the data outputs.
if {[llength $gated_outputs] > 0} {
  set_output_delay -max 900 -clock clk $gated_outputs
  set_output_delay -min 50 -clock clk $gated_outputs
}

# TIMING EXCEPTIONS
# none
