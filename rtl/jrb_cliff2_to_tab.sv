// Two-qubit Clifford index to tableau in four pipeline stages.
module jrb_cliff2_to_tab
  import jrb_pkg::*;
  import jrb_cliff2_pkg::*;
(
    input  logic            clk,
    input  logic            en,
    input  logic [C2_W-1:0] idx,
    output tab_t            tab
);

  // STAGE 1
  logic   [RANK_W-2:0] half;
  logic   [       6:0] quotient;  // a * 8 + b
  logic   [       3:0] s1_a;
  logic   [       2:0] s1_b;
  logic   [       1:0] s1_c;
  logic                s1_d;
  logic   [  NGEN-1:0] s1_sign;

  // STAGES 2 TO 4
  pauli_t              c1;
  pauli_t              s2_c1;
  pauli_t              s2_c2;
  logic   [       1:0] s2_c;
  logic                s2_d;
  logic   [  NGEN-1:0] s2_sign;
  pauli_t              s3_c1;
  pauli_t              s3_c2;
  pauli_t              s3_c3;
  logic                s3_d;
  logic   [  NGEN-1:0] s3_sign;

  // Pick the member of the given rank, counting members in increasing vector order.
  function automatic pauli_t pick(logic [NPAULI-1:0] member, logic [2:0] rank);
    pauli_t       found;
    logic   [4:0] below;
    found = '0;
    below = '0;
    for (int v = 0; v < NPAULI; v++) begin
      if (member[v] && below == 5'(rank)) found = found | PAULI_W'(v);
      below = below + 5'(member[v]);
    end
    return found;
  endfunction

  function automatic logic [NPAULI-1:0] anticommuting(pauli_t column);
    logic [NPAULI-1:0] member;
    for (int v = 0; v < NPAULI; v++) member[v] = symp(PAULI_W'(v), column);
    return member;
  endfunction

  // RANK DIGITS
  // The rank is ((a 8 + b) 3 + c) 2 + d. Dividing by three is a multiply by 171 and a
  // shift, exact for every half rank below 360.
  assign half     = idx[C2_W-1:NGEN+1];
  assign quotient = 7'((16'(half) * 16'd171) >> 9);

  always_ff @(posedge clk) begin
    if (en) begin
      s1_a    <= quotient[6:3];
      s1_b    <= quotient[2:0];
      s1_c    <= half[1:0] - (quotient[1:0] + {quotient[0], 1'b0});
      s1_d    <= idx[NGEN];
      s1_sign <= idx[NGEN-1:0];
    end
  end

  // COLUMN 2
  assign c1 = s1_a + 4'd1;

  always_ff @(posedge clk) begin
    if (en) begin
      s2_c1   <= c1;
      s2_c2   <= pick(anticommuting(c1), s1_b);
      s2_c    <= s1_c;
      s2_d    <= s1_d;
      s2_sign <= s1_sign;
    end
  end

  // COLUMN 3
  always_ff @(posedge clk) begin
    if (en) begin
      s3_c1   <= s2_c1;
      s3_c2   <= s2_c2;
      s3_c3   <= pick(~anticommuting(s2_c1) & ~anticommuting(s2_c2) & 16'hfffe, 3'(s2_c));
      s3_d    <= s2_d;
      s3_sign <= s2_sign;
    end
  end

  // COLUMN 4
  always_ff @(posedge clk) begin
    if (en) begin
      tab.col[0] <= s3_c1;
      tab.col[1] <= s3_c2;
      tab.col[2] <= s3_c3;
      tab.col[3] <= pick(
          ~anticommuting(s3_c1) & ~anticommuting(s3_c2) & anticommuting(s3_c3), 3'(s3_d)
      );
      tab.sign <= s3_sign;
    end
  end

endmodule
