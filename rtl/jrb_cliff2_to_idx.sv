// Two-qubit tableau to Clifford index in two pipeline stages.
module jrb_cliff2_to_idx
  import jrb_pkg::*;
  import jrb_cliff2_pkg::*;
(
    input  logic            clk,
    input  logic            en,
    input  tab_t            tab,
    output logic [C2_W-1:0] idx
);

  logic [       3:0] s1_a;
  logic [       2:0] s1_b;
  logic [       1:0] s1_c;
  logic              s1_d;
  logic [  NGEN-1:0] s1_sign;
  logic [       2:0] count_b;
  logic [       1:0] count_c;
  logic              count_d;
  logic [RANK_W-2:0] triple;

  // Members below the column, one candidate vector each.
  function automatic logic [3:0] rank_below(logic [NPAULI-1:0] member, pauli_t column);
    logic [3:0] count;
    count = '0;
    for (int v = 0; v < NPAULI; v++) begin
      if (member[v] && PAULI_W'(v) < column) count = count + 4'd1;
    end
    return count;
  endfunction

  // COUNTS
  always_comb begin
    logic [NPAULI-1:0] second;
    logic [NPAULI-1:0] third;
    logic [NPAULI-1:0] fourth;
    for (int v = 0; v < NPAULI; v++) begin
      second[v] = symp(PAULI_W'(v), tab.col[0]);
      third[v]  = v != 0 && !second[v] && !symp(PAULI_W'(v), tab.col[1]);
      fourth[v] = !second[v] && !symp(PAULI_W'(v), tab.col[1]) && symp(PAULI_W'(v), tab.col[2]);
    end
    count_b = 3'(rank_below(second, tab.col[1]));
    count_c = 2'(rank_below(third, tab.col[2]));
    count_d = 1'(rank_below(fourth, tab.col[3]));
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s1_a    <= tab.col[0] - 4'd1;
      s1_b    <= count_b;
      s1_c    <= count_c;
      s1_d    <= count_d;
      s1_sign <= tab.sign;
    end
  end

  // INDEX
  assign triple = 9'({s1_a, s1_b}) + 9'({s1_a, s1_b, 1'b0}) + 9'(s1_c);

  always_ff @(posedge clk) begin
    if (en) idx <= {triple, s1_d, s1_sign};
  end

endmodule
