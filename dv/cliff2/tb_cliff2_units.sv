// Two-qubit conversion, product, inverse and emission table against the reference model.
module tb_cliff2_units;
  import jrb_pkg::*;
  import jrb_cliff2_pkg::*;
  import jrb_cliff2_tables_pkg::*;
  import jrb_model_dpi::*;

  localparam int unsigned NRANDOM = 40000;  // random products
  localparam int unsigned WATCHDOG = 200000;

  logic clk;
  logic [C2_W-1:0] conv_idx;
  tab_t conv_tab;
  logic [C2_W-1:0] conv_back;
  tab_t mul_a;
  tab_t mul_b;
  tab_t mul_ab;
  tab_t inv_in;
  tab_t inv_out;

  jrb_cliff2_to_tab u_to_tab (
      .clk(clk),
      .en (1'b1),
      .idx(conv_idx),
      .tab(conv_tab)
  );

  jrb_cliff2_to_idx u_to_idx (
      .clk(clk),
      .en (1'b1),
      .tab(conv_tab),
      .idx(conv_back)
  );

  jrb_cliff2_mul u_mul (
      .clk(clk),
      .en (1'b1),
      .a  (mul_a),
      .b  (mul_b),
      .ab (mul_ab)
  );

  jrb_cliff2_inv u_inv (
      .clk(clk),
      .en (1'b1),
      .tab(inv_in),
      .inv(inv_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  string test_name;
  int errors;
  int checked;
  longint cycle;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("TEST FAILED: %s (cycle %0d)", text, cycle);
    $error("%s", text);
  endtask

  function automatic tab_t model_tab(int idx);
    int packed_tab;
    packed_tab = jrb_c2_to_tab(idx);
    return tab_t'(packed_tab[19:0]);
  endfunction

  always @(posedge clk) cycle++;

  // CONVERSIONS
  // Every index enters once a cycle; the tableau is checked after the index stages and the
  // index after the tableau stages as well.
  task automatic run_conv();
    int expect_tab[$];
    int expect_idx[$];
    for (int step = 0; step < NC2 + TO_TAB_LATENCY + TO_IDX_LATENCY; step++) begin
      @(negedge clk);
      if (step >= TO_TAB_LATENCY && step < NC2 + TO_TAB_LATENCY) begin
        automatic int want = expect_tab.pop_front();
        if (want < 0 || int'(conv_tab) != want) begin
          fail($sformatf(
               "tableau of index %0d is %05h, model %05h", step - TO_TAB_LATENCY, conv_tab, want));
        end
        checked++;
      end
      if (step >= TO_TAB_LATENCY + TO_IDX_LATENCY) begin
        automatic int want = expect_idx.pop_front();
        if (int'(conv_back) != want) begin
          fail($sformatf("index %0d came back as %0d", want, conv_back));
        end
        checked++;
      end
      if (step < NC2) begin
        conv_idx = C2_W'(step);
        expect_tab.push_back(jrb_c2_to_tab(step));
        expect_idx.push_back(step);
      end
    end
    if (checked != 2 * NC2) fail($sformatf("%0d conversions checked", checked));
    $display("conversions checked: %0d", checked);
  endtask

  // PRODUCTS AND INVERSES
  task automatic run_alg();
    int want_mul[$];
    int want_inv[$];
    int total;
    total = NC2 + NRANDOM;
    for (int step = 0; step < total + 1; step++) begin
      @(negedge clk);
      if (step >= 1) begin
        automatic int want = want_mul.pop_front();
        if (int'(mul_ab) != want) begin
          fail($sformatf("product %0d: %05h, model %05h", step - 1, mul_ab, want));
        end
        want = want_inv.pop_front();
        if (want >= 0 && int'(inv_out) != want) begin
          fail($sformatf("inverse %0d: %05h, model %05h", step - 1, inv_out, want));
        end
        checked++;
      end
      if (step < total) begin
        int   a;
        int   b;
        tab_t by_table;
        // every inverse once, then random operands with the identity mixed in
        a = step < NC2 ? step : $urandom_range(0, NC2 - 1);
        b = $urandom_range(0, NC2 - 1);
        if (step % 97 == 0) b = 0;
        if (step % 89 == 0) a = 0;
        mul_a  = model_tab(a);
        mul_b  = model_tab(b);
        inv_in = model_tab(a);
        want_mul.push_back(jrb_c2_to_tab(jrb_c2_mul(a, b)));
        want_inv.push_back(step < NC2 ? jrb_c2_to_tab(jrb_c2_inv(a)) : -1);
        by_table = compose_table(conj_table(model_tab(a)), model_tab(b));
        if (int'(by_table) != jrb_c2_to_tab(jrb_c2_mul(a, b))) begin
          fail($sformatf("image-table product of %0d and %0d: %05h", a, b, by_table));
        end
      end
    end
    if (checked != total) fail($sformatf("%0d products checked", checked));
    $display("products checked: %0d, inverses checked: %0d", checked, NC2);
  endtask

  // EMISSION TABLE
  task automatic run_tables();
    for (int s = 0; s < NSYMP; s++) begin
      automatic int want = jrb_c2_emit(s);
      if (want < 0 || int'(C2_EMIT[s]) != want) begin
        fail($sformatf("C2_EMIT[%0d] = %07h, model %07h", s, C2_EMIT[s], want));
      end
      checked++;
    end
    if (checked != NSYMP) fail($sformatf("%0d entries checked", checked));
    $display("emission entries checked: %0d", checked);
  endtask

  initial begin
    errors  = 0;
    checked = 0;
    cycle   = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    case (test_name)
      "conv":   run_conv();
      "alg":    run_alg();
      "tables": run_tables();
      default:  fail($sformatf("unknown test '%s'", test_name));
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG);
    fail("watchdog");
    $finish;
  end

endmodule
