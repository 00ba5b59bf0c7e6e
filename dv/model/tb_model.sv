// Reference model self-checks run over DPI.
module tb_model;
  import jrb_model_dpi::*;

  int errors;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("DPI check failed: %s", what);
    end
  endtask

  // DPI ARGUMENT TYPES
  task automatic check_marshalling();
    int unsigned s0, s1, s2, s3;
    int unsigned w0, w1, w2, w3;
    int unsigned word;
    chandle lane;
    chandle job;
    chandle dm;
    longint beat;
    int last;
    int beats;

    // xoshiro128** from state 1, 2, 3, 4
    w0   = 1;
    w1   = 2;
    w2   = 3;
    w3   = 4;
    word = jrb_xoshiro_next(w0, w1, w2, w3);
    check(word == 32'd11520, "first xoshiro128** word");
    check(w0 == 32'd7 && w1 == 32'd0 && w2 == 32'd1026 && w3 == 32'd12288,
          "xoshiro128** state after one step");
    word = jrb_xoshiro_next(w0, w1, w2, w3);
    word = jrb_xoshiro_next(w0, w1, w2, w3);
    check(word == 32'd5927040, "third xoshiro128** word");

    // block state drives a lane; the first draws stay in range
    jrb_block_state(32'hdead_beef, 32'h0123_4567, 5, 3, 200, s0, s1, s2, s3);
    check((s0 | s1 | s2 | s3) != 0, "block state is nonzero");
    lane = jrb_lane_new(1, s0, s1, s2, s3);
    for (int i = 0; i < 100; i++) begin
      int idx;
      idx = jrb_lane_next(lane);
      check(idx >= 0 && idx < 11520, "two-qubit index range");
    end
    jrb_lane_free(lane);

    // qubit 7 carries the MEAS slot in TDATA bits 63:56
    job = jrb_job_new(0, 1, 7, 0, 0, 0, 33, 1, 1, 1, 11, 12);
    jrb_job_set_len(job, 0, 3);
    jrb_job_set_dur(job, 4, 6, 10);
    check(jrb_job_bad(job) == 0, "descriptor accepted");
    check(jrb_job_next_shot(job) == 1, "first shot");
    beats = jrb_shot_beats(job);
    beat  = jrb_shot_beat(job, beats - 1);
    check(beat[58:56] == 3'd5, "MEAS slot of qubit 7");
    check(beat[55:0] == 56'd0, "other slots of the MEAS beat");
    check(jrb_shot_tlast(job, beats - 1) == 1, "TLAST on the MEAS beat");
    beat = jrb_reset_beat(job, 0, 128);
    check(beat == 64'h0300_0000_0000_0000, "reset beat of qubit 7");
    jrb_shot_result(job, 0, 128);
    check(jrb_job_next_shot(job) == 0, "job end");
    check(jrb_rec_pending(job) == 3, "record beats");
    beat = jrb_rec_pop(job, last);
    check(beat[63:60] == 4'd1 && last == 0, "block record type and TLAST");
    beat = jrb_rec_pop(job, last);
    check(beat == 64'h0000_0001_0000_0000 && last == 1, "one failed shot");
    beat = jrb_rec_pop(job, last);
    check(beat == 64'h3210_0000_0000_0001 && last == 1, "job-end record");
    jrb_job_free(job);

    // real results
    dm = jrb_dm_new(0, 0);
    jrb_dm_beat(dm, 1, 1, 2, 3, -4, 5, 6, 100, -7);
    check(jrb_dm_i(dm) == 1300.0, "I of one beat");
    check(jrb_dm_q(dm) == -91.0, "Q of one beat");
    jrb_dm_free(dm);
    check(jrb_disc(64'h00ff_ffff_ffff, 0, 1, 0, 0) == 0, "disc sign extension");
  endtask

  initial begin
    int failures;
    errors = 0;
    check_marshalling();
    failures = jrb_selftest(1);
    $display("model self-checks: %0d failures, DPI checks: %0d errors", failures, errors);
    if (failures == 0 && errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("reference model checks failed");
    end
    $finish;
  end

endmodule
