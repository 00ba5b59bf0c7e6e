`verilator_config

// The testbench mixes int counters, 16-bit addresses and int results of DPI calls on
// purpose, and every such value is in range.
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"
