// Generated single-qubit tables against the reference model.
module tb_model_tables;
  import jrb_model_dpi::*;
  import jrb_cliff1_tables_pkg::*;

  initial begin
    int errors;
    int checked;
    errors  = 0;
    checked = 0;

    for (int a = 0; a < 24; a++) begin
      if (int'(C1_INV[a]) != jrb_c1_inv(a)) begin
        errors++;
        $display("C1_INV[%0d] = %0d, model %0d", a, C1_INV[a], jrb_c1_inv(a));
      end
      if (int'(C1_DEC[a]) != jrb_c1_dec(a)) begin
        errors++;
        $display("C1_DEC[%0d] = %h, model %h", a, C1_DEC[a], jrb_c1_dec(a));
      end
      checked += 2;
      for (int b = 0; b < 24; b++) begin
        if (int'(C1_MUL[a][b]) != jrb_c1_mul(a, b)) begin
          errors++;
          $display("C1_MUL[%0d][%0d] = %0d, model %0d", a, b, C1_MUL[a][b], jrb_c1_mul(a, b));
        end
        errors += jrb_check_c1_tables(a, b, int'(C1_MUL[a][b]), int'(C1_INV[a]), int'(C1_DEC[a]));
        checked++;
      end
    end

    $display("table entries checked: %0d, mismatches: %0d", checked, errors);
    if (errors == 0 && checked == 24 * 24 + 2 * 24) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("generated single-qubit tables differ from the model");
    end
    $finish;
  end

endmodule
