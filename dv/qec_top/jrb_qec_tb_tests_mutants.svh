// STREAM_DONE OF EVERY WAITING STREAM
// Three short streams close back to back, so that all three wait on the frontiers together.
// Each poll reads both frontiers and then EVENT, and clears EVENT when it is set. A stream whose
// closing round both frontiers had passed before the EVENT read must have set it by then.
function automatic bit frontiers_passed(input logic [31:0] frontier_x,
                                        input logic [31:0] frontier_z, input int unsigned round);
  return int'(frontier_x - (round + 1)) >= 0 && int'(frontier_z - (round + 1)) >= 0;
endfunction

task automatic test_stream_done_each();
  /*verilator no_inline_task*/
  int lengths[3] = '{2, 2, 3};
  int unsigned close_round[3];
  bit seen[3];
  logic [31:0] frontier_x, frontier_z, event_bits;
  int apart;
  longint start;
  apart = 0;
  u_axil.random_timing = 0;

  for (int burst = 0; burst < 8; burst++) begin
    for (int s = 0; s < 3; s++) begin
      seen[s] = 0;
      for (int k = 0; k < lengths[s]; k++) begin
        if (k == lengths[s] - 1) close_round[s] = planned_round;
        send_beat(random_beat(), (k == 0 ? 1 << SYN_FIRST : 0) |
                  (k == lengths[s] - 1 ? 1 << SYN_FINAL : 0) | (1 << SYN_X_VALID) |
                  (1 << SYN_Z_VALID));
      end
    end

    start = cycle;
    while (!(seen[0] && seen[1] && seen[2]) && cycle - start < 50000) begin
      int fresh;
      reg_read(type_reg(TYPE_X, TREG_FRONTIER), frontier_x);
      reg_read(type_reg(TYPE_Z, TREG_FRONTIER), frontier_z);
      repeat (4) @(posedge clk);
      reg_read(REG_EVENT, event_bits);
      for (int s = 0; s < 3; s++)
        if (!seen[s] && frontiers_passed(frontier_x, frontier_z, close_round[s]))
          check(event_bits[0], $sformatf(
                "burst %0d: EVENT clear after both frontiers (%0d, %0d) passed round %0d", burst,
                frontier_x, frontier_z, close_round[s]));
      if (event_bits[0]) begin
        reg_write(REG_EVENT, 1);
        reg_read(type_reg(TYPE_X, TREG_FRONTIER), frontier_x);
        reg_read(type_reg(TYPE_Z, TREG_FRONTIER), frontier_z);
        fresh = 0;
        for (int s = 0; s < 3; s++)
          if (!seen[s] && frontiers_passed(frontier_x, frontier_z, close_round[s])) begin
            seen[s] = 1;
            fresh++;
          end
        if (fresh > 0 && !(seen[0] && seen[1] && seen[2])) apart++;
      end
    end
    check(seen[0] && seen[1] && seen[2], $sformatf("burst %0d: streams not done", burst));
  end

  // a set left by the last stream
  reg_read(REG_EVENT, event_bits);
  if (event_bits[0]) reg_write(REG_EVENT, 1);
  u_axil.random_timing = 1;
  check(apart >= 4, $sformatf("only %0d clears came between the streams of a burst", apart));
  $display("%0d clears between the streams of a burst", apart);
  drain();
  end_checks();
endtask
