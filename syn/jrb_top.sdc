# Times in ps, as in the ASAP7 libraries.

# CLOCK
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGET
set input_max [expr {0.3 * $clock_period}]
set input_min 50
set output_max [expr {0.3 * $clock_period}]
set output_min 50

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# RESET
# rst_n is a synchronous reset driven by a synchronizer flop in the clk
# domain. It keeps the data budget and is timed like data to the register
# data pins (and through the handshake gating to the ready and valid
# outputs). There is no recovery or removal check and no exception. Before
# placement the net is unbuffered, so its delay to some 50,000 data pins is
# only estimated until the router's repair step builds the buffer tree.
set_input_delay -max $input_max -clock clk [get_ports rst_n]
set_input_delay -min $input_min -clock clk [get_ports rst_n]
