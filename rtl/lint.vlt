`verilator_config

// "abort" is an ordinary signal name in SystemVerilog; the warning concerns
// the generated C++ only, and Verilator renames it there.
lint_off -rule SYMRSVDWORD -file "*/jrb_*_if.sv" -match "*abort*"

// The package holds the project's named limits; a build that uses part of the
// block does not read every one of them.
lint_off -rule UNUSEDPARAM -file "*/jrb_pkg.sv"

// Calibration reaches every unit as one struct, and each unit reads only its
// own fields of it.
lint_off -rule UNUSEDSIGNAL -file "*/jrb_*.sv" -match "*'cfg'*"

// The readout tag travels whole from the measure beat to statistics, and each
// unit on the way reads only the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*/jrb_*_if.sv" -match "*'tag'*"
