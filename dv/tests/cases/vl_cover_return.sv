// Line coverage of Verilator 5.052 never counts an arm that ends in return, and it folds a case of
// returns away with its points (build with --binary --coverage-line and run: the if arm of pick
// and every case arm read 0 in coverage.dat although each one is taken).
module vl_cover_return;
  logic       clk = 1'b0;
  logic [3:0] count = '0;
  logic [1:0] result = '0;

  function automatic logic [1:0] pick(logic [3:0] value);
    if (value[0]) return 2'd3;
    unique case (value[2:1])
      2'd0: return 2'd0;
      2'd1: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  always #1 clk = !clk;

  always_ff @(posedge clk) begin
    count  <= count + 4'd1;
    result <= result ^ pick(count);
    if (count == 4'd15) begin
      $display("result %0d", result);
      $finish;
    end
  end
endmodule
