// A conditional between two array literals passed to an out-of-line function in a loop gives C++
// that does not compile (Verilator 5.052, verilator --binary dv/tests/cases/vl_cond_array_arg.sv).
module vl_cond_array_arg;
  function automatic int pack(input int value[8]);
    /*verilator no_inline_task*/
    return value[0] + 10 * value[7];
  endfunction

  initial begin
    for (int side = 0; side < 2; side++)
    $display("%0d", pack(side != 0 ? '{7, 0, 6, 1, 5, 2, 4, 3} : '{0, 1, 2, 3, 4, 5, 6, 7}));
    $finish;
  end
endmodule
