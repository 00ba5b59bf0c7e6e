`verilator_config

// The package holds the block's named limits and field positions; each build
// reads only those of its own units.
lint_off -rule UNUSEDPARAM -file "*/jrb_qec_pkg.sv"
