`verilator_config

// The testbench mixes int counters, 16-bit addresses and int results of DPI calls on
// purpose, and every such value is in range.
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"

// The testbench keeps its tasks and functions out of line (no_inline_task), and these read
// and write module variables, which Verilator reports as IMPURE. Every top-level test gives
// the same verdict as in the simulator with them out of line (make vl-test).
lint_off -rule IMPURE -file "*dv/*"

// Locals of out-of-line tasks become C++ locals, and Verilator renames those that are C++
// keywords (register).
lint_off -rule SYMRSVDWORD -file "*dv/*"

// The emitter testbench forces the holdoff count of its emitter to reach saturation. A force
// of a variable that an always_ff block writes counts here as a second, blocking driver.
lint_off -rule BLKANDNBLK -file "*rtl/jrb_emit_holdoff.sv"
lint_off -rule MULTIDRIVEN -file "*rtl/jrb_emit_holdoff.sv"
