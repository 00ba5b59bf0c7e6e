// Checks that every RB group's played ops compose to the identity, from the AWG port alone.
module jrb_tb_ident
  import jrb_tb_pkg::*;
  import jrb_model_dpi::*;
(
    input logic          clk,
    input logic          rst_n,
    input longint        cycle,
    input logic          tvalid,
    input logic          tready,
    input logic   [63:0] tdata,
    input logic          tuser,
    input logic          tlast
);

  localparam int OP_NOP = 0;
  localparam int OP_X90 = 1;
  localparam int OP_Y90 = 2;
  localparam int OP_X180 = 3;
  localparam int OP_CZ = 4;
  localparam int OP_MEAS = 5;

  int identity;
  logic [63:0] beats[$];  // accepted beats of the shot in progress
  bit in_shot;
  bit shot_due;  // a whole shot waits for the check at the falling edge
  logic [63:0] due_beats[$];
  int errors;
  int shots_checked;
  int groups_checked;
  int pair_groups_checked;

  initial begin
    errors = 0;
    shots_checked = 0;
    groups_checked = 0;
    pair_groups_checked = 0;
    in_shot = 0;
    shot_due = 0;
    identity = jrb_tab_identity();
    selftest();
  end

  function automatic void fail(input string what);
    $error("identity check: cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  function automatic int slot_op(input logic [63:0] data, input int q);
    return int'(data[8*q+:3]);
  endfunction

  function automatic int slot_vz(input logic [63:0] data, input int q);
    return int'(data[8*q+3+:2]);
  endfunction

  function automatic int slot_partner(input logic [63:0] data, input int q);
    return int'(data[8*q+5+:3]);
  endfunction

  // SELF-TEST
  // Known products, so that a tableau helper that always answers identity cannot pass.
  function automatic void selftest();
    int t;
    t = identity;
    repeat (4) t = jrb_tab_apply(t, 0, OP_X90, 0);
    if (t != identity) fail("X90 four times is not the identity");
    t = jrb_tab_apply(identity, 1, OP_X90, 0);
    if (t == identity) fail("a lone X90 composes to the identity");
    t = jrb_tab_apply(identity, 0, OP_Y90, 0);
    t = jrb_tab_apply(t, 0, OP_Y90, 2);
    if (t == identity) fail("Y90 then Rz(pi) Y90 composes to the identity");
    t = jrb_tab_apply(t, 0, OP_NOP, 2);
    if (t != identity) fail("Y90 then Rz(pi) Y90 Rz(pi) is not the identity");
    t = jrb_tab_apply(identity, 0, OP_NOP, 1);
    if (t == identity) fail("a virtual Z of one quarter turn composes to the identity");
    t = jrb_tab_apply(identity, 0, OP_X180, 0);
    t = jrb_tab_apply(t, 0, OP_X180, 0);
    if (t != identity) fail("X180 twice is not the identity");
    t = jrb_tab_apply(identity, 0, OP_CZ, 0);
    if (t == identity) fail("a lone CZ composes to the identity");
    t = jrb_tab_apply(t, 1, OP_CZ, 0);
    if (t != identity) fail("CZ twice is not the identity");
    selftest_pairs();
  endfunction

  // The model's own two-qubit shots must pass, and fail once one virtual Z is changed.
  function automatic void selftest_pairs();
    chandle job;
    logic [63:0] shot[$];
    int qmap = 'o01234567;
    job = jrb_job_new(1, 'hF, qmap, 1, 9021, 0, 1, 1, 2, 1, 32'h1357_9BDF, 32'h2468_ACE0);
    jrb_job_set_len(job, 0, 6);
    for (int s = 0; s < 2; s++) begin
      void'(jrb_job_next_shot(job));
      shot.delete();
      for (int i = 0; i < jrb_shot_beats(job); i++) shot.push_back(64'(jrb_shot_beat(job, i)));
      for (int p = 0; p < 4; p++) begin
        int first = (qmap >> (6 * p)) & 7;
        int second = (qmap >> (6 * p + 3)) & 7;
        if (pair_product(p, first, second, shot) != identity)
          fail($sformatf("model shot %0d pair %0d does not compose to the identity", s, p));
        shot[1][8*second+3+:2] = shot[1][8*second+3+:2] + 2'd1;
        if (pair_product(p, first, second, shot) == identity)
          fail($sformatf(
               "model shot %0d pair %0d composes to the identity with a changed virtual Z", s, p));
        shot[1][8*second+3+:2] = shot[1][8*second+3+:2] - 2'd1;
      end
    end
    jrb_job_free(job);
  endfunction

  // GROUP PRODUCTS
  function automatic void check_single(input int group, input int q, input logic [63:0] shot[$]);
    int t = identity;
    foreach (shot[i]) begin
      int op = slot_op(shot[i], q);
      if (op == OP_CZ) fail($sformatf("group %0d: CZ on qubit %0d in single-qubit RB", group, q));
      else t = jrb_tab_apply(t, 0, op, slot_vz(shot[i], q));
    end
    groups_checked++;
    if (t != identity)
      fail($sformatf(
           "shot %0d group %0d qubit %0d: played ops compose to tableau %05h, not the identity",
           shots_checked,
           group,
           q,
           t
           ));
  endfunction

  function automatic int pair_product(input int pair, input int first, input int second,
                                      input logic [63:0] shot[$]);
    int t = identity;
    foreach (shot[i]) begin
      int op_first = slot_op(shot[i], first);
      int op_second = slot_op(shot[i], second);
      bit cz_first = op_first == OP_CZ;
      bit cz_second = op_second == OP_CZ;
      if (cz_first || cz_second) begin
        if (!(cz_first && cz_second && slot_partner(
                shot[i], first
            ) == second && slot_partner(
                shot[i], second
            ) == first))
          fail($sformatf(
               "pair %0d beat %0d: CZ slots %02h and %02h do not name each other",
               pair,
               i,
               shot[i][8*first+:8],
               shot[i][8*second+:8]
               ));
        t = jrb_tab_apply(t, 0, OP_NOP, slot_vz(shot[i], first));
        t = jrb_tab_apply(t, 1, OP_NOP, slot_vz(shot[i], second));
        t = jrb_tab_apply(t, 0, OP_CZ, 0);
      end else begin
        t = jrb_tab_apply(t, 0, op_first, slot_vz(shot[i], first));
        t = jrb_tab_apply(t, 1, op_second, slot_vz(shot[i], second));
      end
    end
    return t;
  endfunction

  function automatic void check_pair(input int pair, input int first, input int second,
                                     input logic [63:0] shot[$]);
    int t = pair_product(pair, first, second, shot);
    groups_checked++;
    pair_groups_checked++;
    if (t != identity)
      fail($sformatf(
           "shot %0d pair %0d (qubits %0d, %0d): played ops compose to tableau %05h, not the identity",
           shots_checked,
           pair,
           first,
           second,
           t
           ));
  endfunction

  // The job comes from the scoreboard, which has matched the shot to its job at the TUSER beat.
  function automatic void check_shot(input logic [63:0] shot[$]);
    job_desc_t desc;
    if (tb.u_sb.beat_count < 0) return;
    desc = tb.u_sb.current.desc;
    if (desc.mode == 0) begin
      for (int g = 0; g < 8; g++)
      if (desc.mask[g]) check_single(g, int'((desc.qmap >> (3 * g)) & 7), shot);
      shots_checked++;
    end else if (desc.mode == 1) begin
      for (int p = 0; p < 4; p++)
      if (desc.mask[p])
        check_pair(p, int'((desc.qmap >> (6 * p)) & 7), int'((desc.qmap >> (6 * p + 3)) & 7), shot);
      shots_checked++;
    end
  endfunction

  // BEAT COLLECTION
  always @(posedge clk) begin
    if (!rst_n) begin
      in_shot  = 0;
      shot_due = 0;
      beats.delete();
    end else if (tvalid && tready) begin
      if (tuser) begin
        in_shot = 1;
        beats.delete();
      end
      if (in_shot) begin
        beats.push_back(tdata);
        if (tlast) begin
          due_beats = beats;
          shot_due  = 1;
          in_shot   = 0;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (shot_due && rst_n) check_shot(due_beats);
    shot_due = 0;
  end

endmodule
