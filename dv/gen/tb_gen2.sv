// Generation bench for two-qubit RB: the randomizer feeding jrb_cliff2.
module tb_gen2;
  tb_gen #(.PAIRS(1'b1)) u_bench ();
endmodule
