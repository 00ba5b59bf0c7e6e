`verilator_config

// A checker takes whole handshake buses and structs from its unit and asserts
// on some of their fields only.
lint_off -rule UNUSEDSIGNAL -file "*/chk/jrb_*_chk.sv"
