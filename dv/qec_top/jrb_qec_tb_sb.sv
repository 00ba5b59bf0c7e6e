module jrb_qec_tb_sb
  import jrb_qec_pkg::*;
  import jrb_qec_tb_pkg::*;
#(
    parameter int unsigned D = 5
) (
    input longint cycle
);
  localparam int unsigned S = (D * D - 1) / 2;
  localparam int unsigned NDATA = D * D;

  int     errors = 0;
  longint rows_compared[2];
  longint forwards_compared = 0;
  longint outcomes_compared = 0;
  int     error_limit = 30;

  // model rows of each type not yet applied by the block
  int unsigned row_round[2][$];
  mask_t       row_bits[2][$];

  // counter bases: model counts at the last COUNTERS action and the last ERR clear
  longint      count_base[NERR];
  longint      err_base[NERR];
  longint      discards_base;
  longint      rounds_base;
  longint      defects_base[2];
  longint      weight_base[2];
  longint      windows_base[2];

  // model error counts at the last three falling clock edges and detection events at the last
  // one, newest first
  longint      tick_count[3][NERR];
  longint      tick_defects[2];

  // rows the model committed and the block had not applied at a clear: the block may or may not
  // have committed them before the clear dropped its windows and queues
  longint      rows_slack[2];
  longint      weight_slack[2];

  // stream-end events at the last EVENT read and the last EVENT clear
  longint      events_before;
  longint      events_base;

  function automatic void fail(input string what);
    errors++;
    $error("scoreboard (cycle %0d): %s", cycle, what);
    if (errors == error_limit) begin
      $display("TEST FAILED: scoreboard gives up after %0d mismatches", errors);
      $finish;
    end
  endfunction

  `include "jrb_qec_tb_model.svh"

  initial model_create();

  // Rows that the model has committed are drained after every beat, so that the rows still owed by
  // the block can be counted.
  // largest windows of the model, by passes and by defects
  int max_passes[2];
  int max_defects[2];

  function automatic void collect_rows();
    int unsigned round;
    mask_t bits;
    int rows, defects, passes;
    for (int t = 0; t < 2; t++) begin
      while (model_window_next(t, rows, defects, passes)) begin
        if (passes > max_passes[t]) max_passes[t] = passes;
        if (defects > max_defects[t]) max_defects[t] = defects;
      end
      while (model_commit_next(t, round, bits)) begin
        row_round[t].push_back(round);
        row_bits[t].push_back(bits);
      end
    end
  endfunction

  function automatic void reset();
    model_reset();
    for (int t = 0; t < 2; t++) begin
      row_round[t].delete();
      row_bits[t].delete();
      defects_base[t] = 0;
      weight_base[t]  = 0;
      windows_base[t] = 0;
      rows_slack[t]   = 0;
      weight_slack[t] = 0;
    end
    for (int i = 0; i < NERR; i++) begin
      count_base[i] = 0;
      err_base[i]   = 0;
      for (int k = 0; k < 3; k++) tick_count[k][i] = 0;
    end
    tick_defects = '{default: 0};
    discards_base = 0;
    rounds_base = 0;
    events_base = 0;
  endfunction

  function automatic void clear();
    collect_rows();
    for (int t = 0; t < 2; t++) begin
      rows_slack[t] += row_round[t].size();
      foreach (row_bits[t][i]) weight_slack[t] += $countones(row_bits[t][i]);
    end
    model_clear();
    for (int t = 0; t < 2; t++) begin
      row_round[t].delete();
      row_bits[t].delete();
    end
  endfunction

  function automatic void set_config(bit random_x, bit random_z);
    model_config(random_x, random_z);
  endfunction

  function automatic void syndrome(logic [2*S-1:0] data, logic [SYN_USER_W-1:0] user);
    model_syndrome(data, user);
    collect_rows();
  endfunction

  function automatic void op(logic [OP_W-1:0] data, int unsigned round_next);
    model_op(data);
  endfunction

  function automatic void forward(logic [OP_W-1:0] data, logic [OP_USER_W-1:0] user);
    logic [OP_W-1:0] expected;
    int expected_user;
    forwards_compared++;
    if (!model_forward_next(expected, expected_user))
      fail($sformatf("m_axis_op presents %s user %0d, the model has no op to forward",
                     op_text(data), user));
    else if (expected !== data || OP_USER_W'(expected_user) !== user)
      fail($sformatf("m_axis_op presents %s user %0d, the model %s user %0d", op_text(data), user,
                     op_text(expected), expected_user));
  endfunction

  function automatic void outcome(bit raw);
    model_outcome(raw);
  endfunction

  function automatic void commit(int t, int unsigned round, mask_t bits);
    rows_compared[t]++;
    collect_rows();
    if (row_round[t].size() == 0) begin
      fail($sformatf("%s row of round %0d (%h) applied, the model committed none",
                     t == TYPE_X ? "X" : "Z", round, bits));
      return;
    end
    if (row_round[t][0] != round || row_bits[t][0] != bits)
      fail($sformatf("%s row of round %0d bits %h, the model round %0d bits %h",
                     t == TYPE_X ? "X" : "Z", round, bits, row_round[t][0], row_bits[t][0]));
    void'(row_round[t].pop_front());
    void'(row_bits[t].pop_front());
  endfunction

  function automatic void meas(logic [MEAS_W-1:0] data);
    logic [MEAS_W-1:0] expected;
    outcomes_compared++;
    if (!model_meas_next(expected))
      fail($sformatf("m_axis_meas presents %08h, the model has no corrected outcome", data));
    else if (expected !== data)
      fail($sformatf("m_axis_meas presents %08h, the model %08h", data, expected));
  endfunction

  // Op errors are counted two cycles after their handshake and detection events one cycle after,
  // so COUNTERS and an ERR write take their counts from further back than the other events'.
  function automatic void tick();
    for (int k = 2; k > 0; k--) tick_count[k] = tick_count[k-1];
    for (int i = 0; i < NERR; i++) tick_count[0][i] = model_err_count(i);
    for (int t = 0; t < 2; t++) tick_defects[t] = model_defects(t);
  endfunction

  function automatic bit op_error(int i);
    return i == ERR_BAD_OP || i == ERR_LATE || i == ERR_STAMP;
  endfunction

  function automatic void counters();
    for (int i = 0; i < NERR; i++)
      count_base[i] = op_error(i) ? tick_count[1][i] : model_err_count(i);
    discards_base = model_discards();
    rounds_base = model_rounds();
    for (int t = 0; t < 2; t++) begin
      defects_base[t] = tick_defects[t];
      weight_base[t]  = model_weight(t);
      windows_base[t] = model_windows(t);
    end
  endfunction

  // A case in the cycle of an ERR write leaves its bit set, so the clear takes the counts from
  // before that cycle's events.
  longint err_before[NERR];

  function automatic void err_snapshot();
    for (int i = 0; i < NERR; i++)
      err_before[i] = op_error(i) ? tick_count[2][i] : model_err_count(i);
  endfunction

  function automatic void event_snapshot();
    events_before = model_streams_done();
  endfunction

  function automatic void event_clear(logic bit0);
    if (bit0) events_base = events_before;
  endfunction

  function automatic logic [31:0] exp_event();
    return {31'd0, model_streams_done() > events_base};
  endfunction

  function automatic void err_clear(logic [NERR-1:0] bits);
    for (int i = 0; i < NERR; i++) if (bits[i]) err_base[i] = err_before[i];
  endfunction

  // EXPECTED REGISTER VALUES
  function automatic longint rows_owed(int t);
    collect_rows();
    return row_round[t].size();
  endfunction

  function automatic logic [31:0] exp_err_count(int i);
    return 32'(model_err_count(i) - count_base[i]);
  endfunction

  function automatic logic [31:0] exp_err();
    logic [31:0] bits;
    bits = 0;
    for (int i = 0; i < NERR; i++) bits[i] = model_err_count(i) > err_base[i];
    return bits;
  endfunction

  function automatic logic [31:0] exp_discards();
    return 32'(model_discards() - discards_base);
  endfunction

  function automatic logic [31:0] exp_rounds();
    return 32'(model_rounds() - rounds_base);
  endfunction

  function automatic logic [31:0] exp_defects(int t);
    return 32'(model_defects(t) - defects_base[t]);
  endfunction

  function automatic logic [31:0] exp_weight(int t);
    return 32'(model_weight(t) - weight_base[t]);
  endfunction

  function automatic logic [31:0] exp_windows(int t);
    return 32'(model_windows(t) - windows_base[t]);
  endfunction

  function automatic logic [31:0] exp_frontier(int t);
    return model_frontier(t);
  endfunction

  function automatic logic [31:0] exp_round();
    return model_round_next();
  endfunction

  function automatic void exp_frame(output mask_t x_bits, output mask_t z_bits);
    model_frame(x_bits, z_bits);
  endfunction

  // Nothing may be left in the model for the block to deliver.
  function automatic void check_drained();
    logic [OP_W-1:0] op;
    int user;
    logic [MEAS_W-1:0] data;
    collect_rows();
    for (int t = 0; t < 2; t++)
      if (row_round[t].size() != 0)
        fail($sformatf("%0d %s rows committed by the model never applied by the block",
                       row_round[t].size(), t == TYPE_X ? "X" : "Z"));
    if (model_meas_next(data))
      fail($sformatf("corrected outcome %08h of the model never presented", data));
  endfunction

endmodule
