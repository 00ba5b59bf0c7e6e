// Registered two-qubit tableau inverse.
module jrb_cliff2_inv
  import jrb_cliff2_pkg::*;
(
    input  logic clk,
    input  logic en,
    input  tab_t tab,
    output tab_t inv
);

  tab_t            base;  // Omega M^T Omega with zero signs
  logic [NGEN-1:0] flip;
  tab_t            result;

  // MATRIX
  // Omega swaps x and z of each qubit, so entry (k, j) of the inverse is entry
  // (j xor 1, k xor 1) of the matrix.
  always_comb begin
    base.sign = '0;
    for (int j = 0; j < NGEN; j++) begin
      for (int k = 0; k < NGEN; k++) base.col[j][k] = tab.col[k^1][j^1];
    end
  end

  // SIGNS
  // The base times the tableau is the Pauli with signs flip. Applying that Pauli after
  // the base cancels it, which adds flip . d_j to sign j.
  always_comb begin
    for (int j = 0; j < NGEN; j++) flip[j] = tab.sign[j] ^ image(base, tab.col[j]).sign;
    result.col = base.col;
    for (int j = 0; j < NGEN; j++) result.sign[j] = ^(flip & base.col[j]);
  end

  always_ff @(posedge clk) begin
    if (en) inv <= result;
  end

endmodule
