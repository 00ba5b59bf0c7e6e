// A hierarchical reference to an enum constant of a parameterized instance stops Verilator 5.052
// with an internal fault (verilator --lint-only dv/tests/cases/vl_enum_ref_param.sv).
module vl_enum_ref_leaf #(
    parameter int WIDTH = 4
);
  typedef enum logic {
    IDLE,
    BUSY
  } state_e;

  state_e           state = IDLE;
  logic [WIDTH-1:0] count = '0;
endmodule

module vl_enum_ref_param;
  logic idle;

  vl_enum_ref_leaf #(.WIDTH(8)) u_leaf ();

  assign idle = u_leaf.state == u_leaf.IDLE;
endmodule
