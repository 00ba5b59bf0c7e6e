`verilator_config

// A unit build has the unit's interface ports at its top, where the other side
// of every modport is neither driven nor read.
lint_off -rule UNDRIVEN -file "*/jrb_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/jrb_*_if.sv"

// There a port named like its interface's own signal (meas, flush) hides it
// only inside the implicit interface instance.
lint_off -rule VARHIDDEN -file "*/jrb_*_if.sv"

// The emitter build reads the decomposition and product tables of the
// single-qubit package, and only the algebra reads its inverse table.
lint_off -rule UNUSEDPARAM -file "*/jrb_cliff1_tables_pkg.sv" -match "*'C1_INV'*"
