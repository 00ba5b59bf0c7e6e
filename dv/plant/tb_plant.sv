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
                          output int measured_one, output int shot_count);
    chandle job;
    int result;
    measured_one = 0;
    shot_count   = 0;
    jrb_plant_init(7, rate, 200.0, 0.0);
    job = jrb_job_new(mode, mask, 32'h00FA_C688, ilv_en, ilv_idx, 0, 1, 1, nseq, 2, 32'hDEAD_BEEF,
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
