module dump_geometry;
  import jrb_qec_pkg::*;

  localparam int unsigned DISTANCES[3] = '{3, 5, 7};

  int errors;

  // Print the supports, one line per stabilizer and one per data qubit, and check that the two
  // functions list the same incidences.
  task automatic dump(input int unsigned d, input int unsigned t);
    int stab;
    int qubit;
    int held;
    string line;
    for (int unsigned s = 0; s < qec_stab_count(d); s++) begin
      line = $sformatf("STAB %0d %s %0d", d, t == TYPE_X ? "X" : "Z", s);
      for (int unsigned k = 0; k < 4; k++) begin
        line = {line, $sformatf(" %0d", qec_stab_qubit(d, t, s, k))};
      end
      $display("%s", line);
    end
    for (int unsigned q = 0; q < d * d; q++) begin
      line = $sformatf("QUBIT %0d %s %0d", d, t == TYPE_X ? "X" : "Z", q);
      for (int unsigned k = 0; k < 3; k++) begin
        stab = qec_qubit_stab(d, t, q, k);
        line = {line, $sformatf(" %0d", stab)};
        if (stab < 0) continue;
        held = 0;
        for (int unsigned m = 0; m < 4; m++) begin
          qubit = qec_stab_qubit(d, t, stab, m);
          if (qubit == int'(q)) held = 1;
        end
        if (!held) begin
          $error("D=%0d type %0d: qubit %0d listed in stabilizer %0d that lacks it", d, t, q, stab);
          errors++;
        end
      end
      $display("%s", line);
    end
  endtask

  initial begin
    errors = 0;
    foreach (DISTANCES[i]) begin
      dump(DISTANCES[i], TYPE_X);
      dump(DISTANCES[i], TYPE_Z);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
