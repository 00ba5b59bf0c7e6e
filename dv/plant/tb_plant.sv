module tb_plant;
  import jrb_model_dpi::*;

  import "DPI-C" function int jrb_plant_selftest();
  import "DPI-C" function void jrb_plant_init(
    input int  seed,
    input real rate,
    input real amplitude,
    input real sigma
  );
  import "DPI-C" function void jrb_plant_ground();
  import "DPI-C" function int jrb_plant_beat(
    input int unsigned lo,
    input int unsigned hi
  );

  int errors = 0;
  int shots = 0;
  int excited = 0;

  // Plays every shot of a job into a fresh plant and returns the MEAS outcomes seen.
  task automatic play_job(input int mode, input int mask, input int ilv_en, input int ilv_idx,
                          input int length, input int nseq, input real rate,
                          output int measured_one, output int shot_count,
                          input int unsigned qmap = 32'h00FA_C688);
    chandle job;
    int result;
    measured_one = 0;
    shot_count   = 0;
    jrb_plant_init(7, rate, 200.0, 0.0);
    job = jrb_job_new(mode, mask, qmap, ilv_en, ilv_idx, 0, 1, 1, nseq, 2, 32'hDEAD_BEEF,
                      32'h0BAD_CAFE);
    jrb_job_set_len(job, 0, length);
    jrb_job_set_dur(job, 4, 4, 16);
    while (jrb_job_next_shot(
        job
    )) begin
      jrb_plant_ground();
      for (int t = 0; t < jrb_shot_beats(job); t++) begin
        longint unsigned beat = longint'(jrb_shot_beat(job, t));
        result = jrb_plant_beat(beat[31:0], beat[63:32]);
      end
      if (result[15:8] != 8'(mask) && mode == 0) begin
        $error("shot %0d measured %08b, expected %08b", shot_count, result[15:8], mask);
        errors++;
      end
      measured_one += $countones(result[7:0]);
      shot_count++;
      jrb_shot_result(job, 0, result[7:0]);
    end
    jrb_job_free(job);
  endtask

  // BELL PAIRS BY CZ PARTNER
  function automatic logic [63:0] slot(input int q, input int op, input int partner);
    return 64'({partner[2:0], 2'b00, op[2:0]}) << (8 * q);
  endfunction

  // Makes a Bell pair on each (first[i], second[i]) with Y90 on both, CZ by partner, then
  // three Y90 on the second qubit, and measures all of them.
  function automatic int bell_round(input int first[2], input int second[2]);
    logic [63:0] beat;
    int result;
    jrb_plant_ground();
    beat = '0;
    foreach (first[i]) beat |= slot(first[i], 2, 0) | slot(second[i], 2, 0);
    result = jrb_plant_beat(beat[31:0], beat[63:32]);
    beat   = '0;
    foreach (first[i]) beat |= slot(first[i], 4, second[i]) | slot(second[i], 4, first[i]);
    result = jrb_plant_beat(beat[31:0], beat[63:32]);
    for (int r = 0; r < 3; r++) begin
      beat = '0;
      foreach (first[i]) beat |= slot(second[i], 2, 0);
      result = jrb_plant_beat(beat[31:0], beat[63:32]);
    end
    beat = '0;
    foreach (first[i]) beat |= slot(first[i], 5, 0) | slot(second[i], 5, 0);
    return jrb_plant_beat(beat[31:0], beat[63:32]);
  endfunction

  task automatic check_bell(input int first[2], input int second[2]);
    int result;
    int ones = 0;
    int split = 0;
    for (int round = 0; round < 64; round++) begin
      result = bell_round(first, second);
      foreach (first[i]) begin
        if (result[first[i]] != result[second[i]]) begin
          $error("pair (%0d,%0d) read %0d and %0d, a Bell pair reads equal", first[i], second[i],
                 result[first[i]], result[second[i]]);
          errors++;
        end
        ones += result[first[i]];
      end
      if (result[first[0]] != result[first[1]]) split++;
    end
    if (ones < 32 || ones > 96 || split < 10) begin
      $error("pairs (%0d,%0d) (%0d,%0d): %0d ones of 128, %0d rounds with the pairs apart",
             first[0], second[0], first[1], second[1], ones, split);
      errors++;
    end
  endtask

  initial begin
    int ones;
    int count;
    automatic int lengths[5] = '{1, 2, 7, 50, 300};
    if (!jrb_plant_selftest()) begin
      $error("tableau self-test failed");
      errors++;
    end

    // noise-free RB returns every qubit to ground
    foreach (lengths[i]) begin
      automatic int length = lengths[i];
      play_job(0, 8'hFF, 0, 0, length, 6, 0.0, ones, count);
      if (ones != 0) begin
        $error("length %0d: %0d excited readouts without noise", length, ones);
        errors++;
      end
      play_job(0, 8'hFF, 1, (5 * i + 3) % 24, length, 6, 0.0, ones, count);
      if (ones != 0) begin
        $error("interleaved length %0d: %0d excited readouts without noise", length, ones);
        errors++;
      end
    end

    // entangled pairs, on crossing maps whose CZs start in one beat
    jrb_plant_init(11, 0.0, 200.0, 0.0);
    check_bell('{0, 1}, '{4, 5});
    check_bell('{0, 4}, '{1, 5});
    check_bell('{3, 2}, '{6, 7});

    // noise-free two-qubit RB returns every pair to 00, on straight and crossing maps
    foreach (lengths[i]) begin
      automatic int length = lengths[i];
      play_job(1, 8'h0F, 0, 0, length, 4, 0.0, ones, count, 32'h00FA_C688);
      if (ones != 0) begin
        $error("two-qubit length %0d: %0d excited readouts without noise", length, ones);
        errors++;
      end
      play_job(1, 8'h0F, 1, 1234 * i + 17, length, 4, 0.0, ones, count, {
               8'h00, 3'd7, 3'd3, 3'd6, 3'd2, 3'd5, 3'd1, 3'd4, 3'd0});
      if (ones != 0) begin
        $error("two-qubit crossing map length %0d: %0d excited readouts without noise", length,
               ones);
        errors++;
      end
    end

    // assignment preparation gives one excited readout per group in state 1
    play_job(2, 8'hFF, 0, 0, 0, 3, 0.0, ones, count);
    if (ones != 3 * 2 * 8) begin
      $error("assignment job: %0d excited readouts, expected %0d", ones, 3 * 2 * 8);
      errors++;
    end

    // depolarizing noise randomizes long sequences
    play_job(0, 8'hFF, 0, 0, 300, 20, 0.05, ones, count);
    $display("length 300 at error rate 0.05: %0d of %0d readouts excited", ones, 8 * count);
    if (ones < 8 * count / 4 || ones > 3 * 8 * count / 4) begin
      $error("noisy plant far from depolarized");
      errors++;
    end

    if (errors == 0) $display("TEST PASSED: plant_identity");
    else begin
      $display("TEST FAILED: plant_identity with %0d errors", errors);
      $error("failed");
    end
    $finish;
  end

endmodule
