// TWO-QUBIT RB
function automatic int unsigned pair_qmap(input int qubit[8]);
  int unsigned map = 0;
  for (int g = 0; g < 8; g++) map |= (qubit[g] & 7) << (3 * g);
  return map;
endfunction

function automatic job_desc_t rb2_job(input int id, input int unsigned mask, input int nseq,
                                      input int shots, input int lengths[$]);
  job_desc_t job = rb_job(id, mask, lengths.size(), nseq, shots);
  job.mode = 1;
  foreach (lengths[i]) job.len[i] = lengths[i];
  return job;
endfunction

// Stall cycles the bench counted before the last reset, which clears AWG_STALLS.
int rb2_stall_base = 0;

// Every RB2 test ends here: no late op, and no error bit beyond those the test expects.
task automatic rb2_finish(input logic [31:0] expected_err);
  /*verilator no_inline_task*/
  logic [31:0] value;
  u_axil.read_ok(REG_LATE_OPS, value);
  check(value == 0, $sformatf("LATE_OPS %0d at the end, expected 0", value));
  u_axil.read_ok(REG_ERR, value);
  check(value == expected_err, $sformatf("ERR 0x%0h at the end, expected 0x%0h", value,
                                         expected_err));
  u_axil.read_ok(REG_AWG_STALLS, value);
  check(value == u_awg.stall_cycles - rb2_stall_base, $sformatf(
        "AWG_STALLS %0d, the bench counted %0d", value, u_awg.stall_cycles - rb2_stall_base));
  check(u_sb.beats_checked > 0 && u_sb.records_checked > 0, "no beat or record was compared");
endtask

// The recovery the model plays must be the one of the separate recovery routine.
int rb2_recoveries;

task automatic watch_recoveries();
  /*verilator no_inline_task*/
  int seen = u_sb.shots_seen;
  forever begin
    @(posedge clk);
    if (u_sb.shots_seen == seen) continue;
    seen = u_sb.shots_seen;
    if (u_sb.current.desc.mode != 1) continue;
    for (int p = 0; p < 4; p++) begin
      int want;
      int played;
      if (!u_sb.current.desc.mask[p]) continue;
      want = jrb_recovery(1, int'(u_sb.current.desc.ilv_en), int'(u_sb.current.desc.ilv_idx),
                          jrb_shot_length(u_sb.current.model), u_sb.current.desc.seed_lo,
                          u_sb.current.desc.seed_hi, p, jrb_shot_len_idx(u_sb.current.model),
                          jrb_shot_seq(u_sb.current.model));
      played = jrb_shot_recovery(u_sb.current.model, p);
      check(want == played && want >= 0 && want < 11520, $sformatf(
            "shot %0d pair %0d: recovery %0d in the shot, %0d from the recovery routine",
            seen,
            p,
            played,
            want
            ));
      rb2_recoveries++;
    end
  end
endtask

// END TO END
task automatic test_rb2_e2e();
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] value;
  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 85;
  u_res.ready_percent  = 70;
  setup(default_cal());
  clear_errors();
  u_axil.write_ok(REG_IRQ_MASK, 32'h7);
  rb2_recoveries = 0;
  fork
    watch_recoveries();
  join_none

  // four pairs in order, short lengths
  job = rb2_job(241, 8'h0F, 2, 2, '{1, 2, 6, 21});
  push(job);

  // a crossing map, length 4,096 and length 1, with active reset
  job = rb2_job(242, 8'h0F, 1, 1, '{4096, 1});
  job.qmap = pair_qmap('{6, 1, 3, 4, 0, 7, 5, 2});
  job.reset_en = 1;
  push(job);

  wait_done(1500000);
  disable fork;
  check(rb2_recoveries == 4 * (2 * 4 * 2 + 2), $sformatf(
        "%0d recoveries compared, expected %0d", rb2_recoveries, 4 * (2 * 4 * 2 + 2)));
  check(u_sb.shots_seen == 2 * 4 * 2 + 2, $sformatf("%0d shots, expected 18", u_sb.shots_seen));
  check(u_sb.shots_survived_all == u_sb.shots_valid && u_sb.shots_valid == u_sb.shots_seen,
        $sformatf(
        "%0d shots, %0d valid, %0d all ground",
        u_sb.shots_seen,
        u_sb.shots_valid,
        u_sb.shots_survived_all
        ));
  check(u_res.records == 2 * 4 * 4 + 1 + 2 * 4 + 1, $sformatf(
        "%0d records, expected %0d", u_res.records, 2 * 4 * 4 + 1 + 2 * 4 + 1));
  u_axil.read_ok(REG_IRQ_STATUS, value);
  check(value == 1, $sformatf("IRQ_STATUS 0x%0h, expected job done alone", value));
  check(irq == 1, "irq low with job done enabled");
  rb2_finish(0);
endtask

// CZ PARTNERS ON ADJACENT AND CROSSING PAIRS
// The same two pairs of qubits are joined first as (0,1),(4,5), then as (0,4),(1,5). The plant
// counts its CZs by qubit pair, so each job must entangle exactly its own pairs.
task automatic check_cz_pairs(input int baseline[8][8], input int qubit[8], input int unsigned mask,
                              input string label);
  /*verilator no_inline_task*/
  for (int a = 0; a < 8; a++)
    for (int b = a + 1; b < 8; b++) begin
      int count = u_plant.cz_count[a][b] - baseline[a][b];
      bit joined = 0;
      for (int p = 0; p < 4; p++)
        if (mask[p] && ((qubit[2*p] == a && qubit[2*p+1] == b) ||
                        (qubit[2*p] == b && qubit[2*p+1] == a)))
          joined = 1;
      if (joined) check(count > 0, $sformatf("%s: no CZ between qubits %0d and %0d", label, a, b));
      else
        check(count == 0, $sformatf(
              "%s: %0d CZs between qubits %0d and %0d, which are no pair", label, count, a, b));
    end
endtask

task automatic test_rb2_cross();
  /*verilator no_inline_task*/
  job_desc_t job;
  int baseline[8][8];
  int maps[3][8] = '{
      '{0, 1, 4, 5, 2, 3, 6, 7},
      '{0, 4, 1, 5, 2, 3, 6, 7},
      '{5, 1, 4, 0, 7, 3, 6, 2}
  };
  int unsigned masks[3] = '{8'h03, 8'h03, 8'h0F};
  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 90;
  setup(default_cal());
  clear_errors();
  for (int i = 0; i < 3; i++) begin
    baseline = u_plant.cz_count;
    job = rb2_job(251 + i, masks[i], 2, 2, '{1, 5, 14});
    job.qmap = pair_qmap(maps[i]);
    push(job);
    wait_done(200000);
    check_cz_pairs(baseline, maps[i], masks[i], $sformatf("job %0d", 251 + i));
  end
  check(u_sb.shots_survived_all == u_sb.shots_seen, $sformatf(
        "%0d of %0d shots read all ground", u_sb.shots_survived_all, u_sb.shots_seen));
  rb2_finish(0);
endtask

// INTERLEAVED RB2
task automatic test_rb2_ilv_identity();
  /*verilator no_inline_task*/
  job_desc_t job;
  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 90;
  setup(default_cal());
  clear_errors();
  job = rb2_job(261, 8'h0F, 2, 2, '{1, 3, 12, 40});
  job.ilv_en  = 1;
  job.ilv_idx = 0;
  push(job);
  wait_done(400000);
  check(u_sb.shots_survived_all == u_sb.shots_seen, $sformatf(
        "%0d of %0d shots read all ground", u_sb.shots_survived_all, u_sb.shots_seen));
  rb2_finish(0);
endtask

// The interleaved gates are CZ (one CZ) and SWAP (three CZs), so every interleaved copy adds
// at least that many CZs to its pair.
task automatic run_ilv_gate(input int id, input string name, input int tableau, input int cores,
                            input int qubit[8]);
  /*verilator no_inline_task*/
  job_desc_t job;
  int index;
  int entry;
  int baseline[8][8];
  int lengths[$] = '{1, 2, 9, 33};
  int interleaved;
  index = jrb_c2_from_tab(tableau);
  check(index > 0 && index < 11520, $sformatf("%s converts to index %0d", name, index));
  entry = jrb_c2_emit(index >> 4);
  check(entry >= 0 && entry[1:0] == cores, $sformatf(
        "%s (index %0d) is emitted with %0d CZs, expected %0d", name, index, entry[1:0], cores));
  $display("[%0d] interleaved %s is index %0d, emission entry 0x%0h", cycle, name, index, entry);
  job = rb2_job(id, 8'h0F, 2, 2, lengths);
  job.ilv_en = 1;
  job.ilv_idx = index;
  job.qmap = pair_qmap(qubit);
  baseline = u_plant.cz_count;
  push(job);
  wait_done(400000);
  interleaved = 0;
  foreach (lengths[i]) interleaved += 2 * 2 * lengths[i] * cores;
  for (int p = 0; p < 4; p++) begin
    int count = u_plant.cz_total(qubit[2*p], qubit[2*p+1]) -
        (qubit[2*p] < qubit[2*p+1] ? baseline[qubit[2*p]][qubit[2*p+1]] :
                                     baseline[qubit[2*p+1]][qubit[2*p]]);
    check(count >= interleaved, $sformatf(
          "%s: pair %0d played %0d CZs, fewer than its %0d interleaved CZs",
          name,
          p,
          count,
          interleaved
          ));
  end
  check_cz_pairs(baseline, qubit, 8'h0F, $sformatf("interleaved %s", name));
endtask

task automatic test_rb2_ilv_cz();
  /*verilator no_inline_task*/
  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 90;
  setup(default_cal());
  clear_errors();

  // X1 to X1 Z2, X2 to Z1 X2
  run_ilv_gate(271, "CZ", 9 | 2 << 4 | 6 << 8 | 8 << 12, 1, '{2, 6, 0, 5, 7, 1, 4, 3});

  // X1 to X2, Z1 to Z2 and back
  run_ilv_gate(272, "SWAP", 4 | 8 << 4 | 1 << 8 | 2 << 12, 3, '{0, 1, 2, 3, 4, 5, 6, 7});
  check(u_sb.shots_survived_all == u_sb.shots_seen, $sformatf(
        "%0d of %0d shots read all ground", u_sb.shots_survived_all, u_sb.shots_seen));
  rb2_finish(0);
endtask

// REJECTION BOUNDARY
// In each two-qubit case of the list the pair's first word holds 11,519 and 11,520, in either
// order, so the block starts with C(11519) whether the rejected candidate comes first or last.
task automatic test_rb2_rejection_boundary();
  /*verilator no_inline_task*/
  string path;
  bit ok;
  boundary_case_t cases[$];
  boundary_case_t pairs[$];
  job_desc_t job;
  chandle model;
  int shots;
  if (!$value$plusargs("BOUNDARY_FILE=%s", path)) path = "dv/tests/cases/rejection_boundary.txt";
  read_boundary_cases(path, cases, ok);
  if (!ok) bail("the boundary list is missing or unreadable");
  foreach (cases[i]) if (cases[i].mode2q == 1) pairs.push_back(cases[i]);
  check(pairs.size() == 2, $sformatf("%0d two-qubit cases in %s, expected 2", pairs.size(), path));

  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 80;
  setup(default_cal());
  clear_errors();
  shots = 0;
  foreach (pairs[i]) begin
    int unsigned state[4];
    logic [31:0] word;
    int candidate[2];
    int found;
    check(pairs[i].group >= 0 && pairs[i].group < 4, $sformatf(
          "%s: pair %0d out of range", pairs[i].name, pairs[i].group));
    check(pairs[i].index[0] == 11519, $sformatf(
          "%s: first index %0d, the boundary case needs 11519", pairs[i].name, pairs[i].index[0]));
    jrb_block_state(pairs[i].seed_lo, pairs[i].seed_hi, pairs[i].group, 0, 0, state[0], state[1],
                    state[2], state[3]);
    word = jrb_xoshiro_next(state[0], state[1], state[2], state[3]);
    candidate[0] = int'(word[13:0]);
    candidate[1] = int'(word[27:14]);
    check(word == pairs[i].word && candidate[0] + candidate[1] == 2 * 11520 - 1 &&
              (candidate[0] == 11520 || candidate[1] == 11520), $sformatf(
          "%s: first word %08h, the list gives %08h", pairs[i].name, word, pairs[i].word));

    job = rb2_job(281 + i, 8'h0F, 1, 3, '{3, 1, 2});
    job.seed_lo = pairs[i].seed_lo;
    job.seed_hi = pairs[i].seed_hi;

    // the model plays the listed indices in the boundary block
    model = jrb_job_new(1, int'(job.mask), job.qmap, 0, 0, 0, int'(job.job_id), int'(job.nlen),
                        int'(job.nseq), int'(job.shots), job.seed_lo, job.seed_hi);
    for (int l = 0; l < 16; l++) jrb_job_set_len(model, l, int'(job.len[l]));
    found = 0;
    while (jrb_job_next_shot(
        model
    ) != 0) begin
      if (jrb_shot_len_idx(model) != 0) continue;
      found++;
      for (int c = 0; c < 3; c++)
      check(jrb_shot_cliff(model, pairs[i].group, c) == pairs[i].index[c], $sformatf(
            "%s: Clifford %0d is %0d in the model, %0d in the list",
            pairs[i].name,
            c,
            jrb_shot_cliff(
                model, pairs[i].group, c
            ),
            pairs[i].index[c]
            ));
    end
    jrb_job_free(model);
    check(found == 3, $sformatf("%s: %0d boundary shots in the model", pairs[i].name, found));
    push(job);
    shots += 3 * 3;
    $display("[%0d] %s: pair %0d seed %08h_%08h starts with C(%0d)", cycle, pairs[i].name,
             pairs[i].group, pairs[i].seed_hi, pairs[i].seed_lo, pairs[i].index[0]);
  end
  wait_done(300000);
  check(u_sb.shots_seen == shots, $sformatf("%0d shots, expected %0d", u_sb.shots_seen, shots));
  rb2_finish(0);
endtask

// BACKPRESSURE
// TREADY drops on the beats that start a CZ and once more while it runs, at random, and from
// every window until after its reset beat.
task automatic test_rb2_backpressure();
  /*verilator no_inline_task*/
  job_desc_t job;
  int window_holds;
  int windows_before;
  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 80;
  u_awg.cz_hold_max    = 12;
  u_res.ready_percent  = 60;
  setup(default_cal());
  clear_errors();
  window_holds = 0;
  fork
    forever begin
      @(posedge clk);
      if (u_plant.win_open && cycle >= u_plant.win_first) begin
        u_awg.hold_low = 1;
        `JRB_WAIT_FOR(!u_plant.win_open, 5000)
        repeat ($urandom_range(1, 40)) @(posedge clk);
        u_awg.hold_low = 0;
        window_holds++;
      end
    end
  join_none
  windows_before = u_plant.window_count;
  job = rb2_job(291, 8'h0F, 2, 2, '{1, 4, 17, 60});
  job.reset_en = 1;
  push(job);
  job = rb2_job(292, 8'h0F, 1, 2, '{8, 1});
  job.qmap = pair_qmap('{3, 4, 7, 0, 1, 6, 2, 5});
  push(job);
  wait_done(800000);
  repeat (60) @(posedge clk);
  disable fork;
  u_awg.hold_low = 0;
  check(u_awg.cz_holds > 100, $sformatf("only %0d holds on CZ beats", u_awg.cz_holds));
  check(window_holds == u_plant.window_count - windows_before, $sformatf(
        "%0d of %0d windows held TREADY low",
        window_holds,
        u_plant.window_count - windows_before
        ));
  check(u_sb.reset_beats_seen == 16, $sformatf("%0d reset beats, expected 16",
                                               u_sb.reset_beats_seen));
  check(u_sb.feedback_min == FB_CYCLES && u_sb.feedback_max == FB_CYCLES, $sformatf(
        "reset beats %0d to %0d cycles after the last window beat, expected %0d",
        u_sb.feedback_min,
        u_sb.feedback_max,
        FB_CYCLES
        ));
  check(u_sb.shots_survived_all == u_sb.shots_seen, $sformatf(
        "%0d of %0d shots read all ground", u_sb.shots_survived_all, u_sb.shots_seen));
  $display("[%0d] %0d CZ holds, %0d window holds, %0d stall cycles", cycle, u_awg.cz_holds,
           window_holds, u_awg.stall_cycles);
  rb2_finish(0);
endtask

// ACTIVE RESET ON PAIRS
// The noisy plant leaves pairs with one or both qubits excited. Every reset beat must flip
// exactly the pair qubits that read 1, and nothing on the qubits of disabled pairs.
task automatic test_rb2_active_reset();
  /*verilator no_inline_task*/
  job_desc_t job;
  int qubit[8] = '{4, 1, 6, 3, 0, 7, 2, 5};
  logic [7:0] enabled;
  int resets;
  int split;
  int both;
  u_awg.ready_percent = 90;
  u_plant.set_rate(0.04);
  setup(default_cal());
  clear_errors();
  enabled = 0;
  foreach (qubit[i]) if (i < 2 || (i >= 4 && i < 6)) enabled[qubit[i]] = 1;
  resets = 0;
  split = 0;
  both = 0;
  fork
    begin
      logic [7:0] states;
      bit invalid;
      bit in_shot;
      in_shot = 0;
      forever begin
        @(posedge clk);
        if (ro_done) begin
          states  = ro_states;
          invalid = ro_invalid;
        end
        if (!(m_axis_awg_tvalid && m_axis_awg_tready)) continue;
        if (m_axis_awg_tuser) in_shot = 1;
        if (!in_shot && m_axis_awg_tlast) begin
          logic [63:0] want = '0;
          for (int q = 0; q < 8; q++)
          if (enabled[q] && states[q] && !invalid) want[8*q+:8] = 8'h03;
          check(m_axis_awg_tdata == want, $sformatf(
                "reset beat %016h, read %08b on qubits %08b wants %016h",
                m_axis_awg_tdata,
                states,
                enabled,
                want
                ));
          for (int p = 0; p < 4; p += 2) begin
            bit first = states[qubit[2*p]];
            bit second = states[qubit[2*p+1]];
            if (first != second) split++;
            if (first && second) both++;
          end
          resets++;
        end
        if (m_axis_awg_tlast) in_shot = 0;
      end
    end
  join_none
  job = rb2_job(301, 8'h05, 3, 3, '{1, 4, 12});
  job.qmap = pair_qmap(qubit);
  job.reset_en = 1;
  push(job);
  wait_done(600000);
  disable fork;
  check(u_plant.injected() > 0, "noisy plant injected no error");
  check(resets == u_sb.shots_seen && u_sb.reset_beats_seen == u_sb.shots_seen, $sformatf(
        "%0d shots, %0d reset beats seen here, %0d by the scoreboard",
        u_sb.shots_seen,
        resets,
        u_sb.reset_beats_seen
        ));
  check(split > 0 && both > 0, $sformatf(
        "pairs read one qubit excited %0d times and both %0d times, both cases are needed",
        split,
        both
        ));
  check(u_sb.feedback_min == FB_CYCLES && u_sb.feedback_max == FB_CYCLES, $sformatf(
        "reset beats %0d to %0d cycles after the last window beat, expected %0d",
        u_sb.feedback_min,
        u_sb.feedback_max,
        FB_CYCLES
        ));
  $display("[%0d] %0d reset beats, %0d pairs with one qubit excited, %0d with both", cycle, resets,
           split, both);
  rb2_finish(0);
endtask

// NOISE-FREE PLANT
// One tableau holds all eight qubits, so entangled pairs come back exactly and every shot
// must read all ground. The holdoff is exact because TREADY stays high.
task automatic test_rb2_noise_free();
  /*verilator no_inline_task*/
  job_desc_t job;
  u_sb.expect_survival = 1;
  u_sb.exact_start = 1;
  setup(default_cal());
  clear_errors();
  job = rb2_job(311, 8'h0F, 3, 3, '{1, 2, 3, 7, 25, 90});
  push(job);
  job = rb2_job(312, 8'h0A, 2, 2, '{4, 11});
  job.qmap = pair_qmap('{7, 6, 5, 4, 3, 2, 1, 0});
  push(job);
  wait_done(800000);
  check(u_sb.shots_seen == 3 * 6 * 3 + 2 * 2 * 2, $sformatf("%0d shots", u_sb.shots_seen));
  check(u_sb.shots_survived_all == u_sb.shots_seen && u_sb.shots_valid == u_sb.shots_seen,
        $sformatf(
        "%0d of %0d shots valid, %0d read all ground",
        u_sb.shots_valid,
        u_sb.shots_seen,
        u_sb.shots_survived_all
        ));
  rb2_finish(0);
endtask

// MODES BACK TO BACK
// Jobs of every mode follow each other without a gap, so the lanes switch between the single-
// and two-qubit algebra while the previous job's last shot still plays.
task automatic test_rb2_mixed();
  /*verilator no_inline_task*/
  job_desc_t job;
  u_sb.expect_survival = 1;
  u_sb.exact_start = 1;
  setup(default_cal());
  clear_errors();
  job = rb2_job(321, 8'h0F, 1, 2, '{3, 1});
  push(job);
  job = rb_job(322, 8'hFF, 2, 1, 2);
  push(job);
  job = rb2_job(323, 8'h06, 1, 1, '{1, 8});
  job.ilv_en = 1;
  job.ilv_idx = 11519;
  job.qmap = pair_qmap('{0, 0, 7, 2, 3, 6, 0, 0});
  push(job);
  job = rb_job(324, 8'h0F, 1, 1, 1);
  job.mode = 3;
  push(job);
  wait_done(300000);
  job = rb2_job(325, 8'h09, 2, 1, '{2, 5});
  job.reset_en = 1;
  push(job);
  job = rb_job(326, 8'h81, 1, 1, 2);
  job.ilv_en = 1;
  job.ilv_idx = 23;
  push(job);
  job = rb2_job(327, 8'h0F, 1, 1, '{1});
  push(job);
  wait_done(300000);
  check(u_sb.shots_valid == u_sb.shots_seen, $sformatf(
        "%0d of %0d shots valid", u_sb.shots_valid, u_sb.shots_seen));
  rb2_finish(0);
endtask

// ABORT OF A TWO-QUBIT JOB
// The flush must drop every Clifford and recovery of the issued shots, so the job after each
// abort plays exactly the model's beats.
task automatic test_rb2_abort();
  /*verilator no_inline_task*/
  job_desc_t job;
  int base;
  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 90;
  setup(default_cal());
  clear_errors();

  // during the gates of a long sequence
  job = rb2_job(331, 8'h0F, 2, 3, '{30, 60});
  base = u_sb.shots_seen;
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen >= base + 4 && u_sb.state == 1 && u_sb.beat_index > 40, 200000)
  abort();
  wait_done(100000);

  // during a window
  job = rb2_job(332, 8'h0F, 1, 3, '{10});
  base = u_sb.shots_seen;
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen >= base + 2 && u_plant.win_open && cycle >= u_plant.win_first + 5,
                100000)
  abort();
  wait_done(100000);

  // while the next job, single-qubit, has its first shot issued
  job = rb2_job(333, 8'h0F, 1, 2, '{25});
  push(job);
  job = rb_job(334, 8'hFF, 1, 1, 2);
  push(job);
  `JRB_WAIT_FOR(
      u_sb.state == 1 && u_sb.current.desc.job_id == 333 && u_sb.current_done && u_sb.beat_index > 5,
      100000)
  abort();
  wait_done(100000);

  // and the other way round
  job = rb_job(335, 8'hFF, 1, 1, 2);
  job.len[0] = 40;
  push(job);
  job = rb2_job(336, 8'h0F, 1, 2, '{6});
  push(job);
  `JRB_WAIT_FOR(
      u_sb.state == 1 && u_sb.current.desc.job_id == 335 && u_sb.current_done && u_sb.beat_index > 5,
      100000)
  abort();
  wait_done(100000);

  // later jobs run exactly as the model says
  job = rb2_job(337, 8'h0F, 2, 2, '{1, 9});
  push(job);
  job = rb2_job(338, 8'h0F, 1, 1, '{4});
  job.ilv_en = 1;
  job.ilv_idx = 6144;
  push(job);
  wait_done(200000);
  rb2_finish(1 << ERR_MISSED);
endtask

// LENGTH 4096 AT THE SHORTEST DURATIONS
// With every op at 4 cycles and an identity interleaved gate, two Cliffords a pair must be
// expanded for every few beats, which is where ops would first go out late.
task automatic test_rb2_fast_4096();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  value = default_cal();
  value.dur_x90 = 4;
  value.dur_x180 = 4;
  value.dur_cz = 4;
  u_sb.expect_survival = 1;
  setup(value);
  clear_errors();
  job = rb2_job(341, 8'h0F, 1, 1, '{4096, 2});
  job.ilv_en  = 1;
  job.ilv_idx = 0;
  job.qmap = pair_qmap('{1, 6, 2, 5, 0, 7, 3, 4});
  push(job);
  job = rb2_job(342, 8'h0F, 1, 1, '{4096});
  push(job);
  wait_done(1000000);
  check(u_sb.shots_seen == 3 && u_sb.shots_survived_all == 3, $sformatf(
        "%0d shots, %0d read all ground, expected 3", u_sb.shots_seen, u_sb.shots_survived_all));
  check(u_sb.beats_checked > 2 * 4096 * 4, $sformatf(
        "%0d beats for two shots of 4,096 Cliffords", u_sb.beats_checked));
  rb2_finish(0);
endtask

// RANDOM TWO-QUBIT JOBS
// Each round draws durations, readout timing, stalls and one to three jobs with random maps,
// masks, lengths, interleaved gates and active reset. The plant is noise-free.
function automatic job_desc_t random_rb2_job(input int id);
  job_desc_t job;
  int qubit[8];
  int lengths[$];
  int special[3] = '{0, 6144, 11519};
  for (int i = 0; i < 8; i++) qubit[i] = i;
  qubit.shuffle();
  repeat ($urandom_range(1, 4)) begin
    case ($urandom_range(0, 5))
      0: lengths.push_back(1);
      1: lengths.push_back($urandom_range(2, 4));
      2: lengths.push_back($urandom_range(200, 300));
      default: lengths.push_back($urandom_range(5, 60));
    endcase
  end
  job = rb2_job(id, $urandom_range(1, 15), $urandom_range(1, 2), $urandom_range(1, 3), lengths);
  job.qmap = pair_qmap(qubit);
  job.ilv_en = $urandom_range(0, 1);
  job.ilv_idx = $urandom_range(0, 1) ? special[$urandom_range(0, 2)] : $urandom_range(0, 11519);
  job.reset_en = $urandom_range(0, 1);
  return job;
endfunction

task automatic test_rb2_random();
  /*verilator no_inline_task*/
  int rounds;
  int jobs;
  int id;
  cal_t value;
  job_desc_t job;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
  u_sb.expect_survival = 1;
  clear_errors();
  id = 1;
  jobs = 0;
  for (int round = 0; round < rounds; round++) begin
    value = default_cal();
    value.dur_x90 = $urandom_range(4, 12);
    value.dur_x180 = $urandom_range(4, 12);
    value.dur_cz = $urandom_range(4, 40);
    value.ro_delay = $urandom_range(0, 20);
    value.ro_beats = $urandom_range(16, 40);
    value.rep_delay = $urandom_range(128, 400);
    value.settle = $urandom_range(128, 400);
    u_awg.ready_percent = $urandom_range(60, 100);
    u_res.ready_percent = $urandom_range(50, 100);
    setup(value);
    repeat ($urandom_range(1, 3)) begin
      job = random_rb2_job(id);
      $display("[%0d] round %0d job %0d: mask %0h map %06h lengths %0d from %0d", cycle, round, id,
               job.mask, job.qmap, job.nlen, job.len[0]);
      $display("    %0d sequences, %0d shots, interleaved %0d (%0d), reset %0d", job.nseq,
               job.shots, job.ilv_en, job.ilv_idx, job.reset_en);
      push(job);
      id++;
      jobs++;
    end
    wait_done(2000000);
  end
  check(u_sb.shots_valid == u_sb.shots_seen && u_sb.shots_survived_all == u_sb.shots_seen,
        $sformatf(
        "%0d shots, %0d valid, %0d all ground",
        u_sb.shots_seen,
        u_sb.shots_valid,
        u_sb.shots_survived_all
        ));
  $display("[%0d] %0d jobs in %0d rounds", cycle, jobs, rounds);
  rb2_finish(0);
endtask

// ONE-SIDED INTERLEAVED GATES
// Ops of the interleaved gate on each qubit of its pair, from the emission table.
function automatic void gate_ops(input int index, output int first, output int second);
  int entry;
  int cores;
  int flips;
  int pauli[2];
  entry = jrb_c2_emit(index >> 4);
  cores = entry & 3;
  flips = (index ^ (entry >> 22)) & 15;
  for (int i = 0; i < 2; i++) begin
    int x = (flips >> (2 * i + 1)) & 1;
    int z = (flips >> (2 * i)) & 1;
    pauli[i] = x ? (z ? 6 : 4) : (z ? 2 : 0);
  end
  first = jrb_c1_dec(jrb_c1_mul((entry >> 2) & 31, pauli[0])) >> 12;
  second = jrb_c1_dec(jrb_c1_mul((entry >> 7) & 31, pauli[1])) >> 12;
  first += (jrb_c1_dec((entry >> 12) & 31) >> 12) + (cores > 0 ? 2 * cores - 1 : 0);
  second += (jrb_c1_dec((entry >> 17) & 31) >> 12) + (cores > 0 ? 2 * cores - 1 : 0);
endfunction

// The queues fill before a shot starts, and the start waits for 16 ops on every qubit. A gate
// with all its ops on one qubit makes that qubit's queue run ahead of its partner's.
task automatic test_rb2_ilv_one_sided();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  int best[2];
  int most[2];
  value = default_cal();
  value.dur_x90 = 4;
  value.dur_x180 = 4;
  value.dur_cz = 4;
  value.rep_delay = 128;
  u_sb.expect_survival = 1;
  setup(value);
  clear_errors();
  most = '{-1, -1};
  best = '{0, 0};
  for (int index = 0; index < 11520; index++) begin
    int first;
    int second;
    gate_ops(index, first, second);
    if (second == 0 && first > most[0]) begin
      most[0] = first;
      best[0] = index;
    end
    if (first == 0 && second > most[1]) begin
      most[1] = second;
      best[1] = index;
    end
  end
  check(most[0] >= 3 && most[1] >= 3, $sformatf(
        "the most one-sided gates have %0d and %0d ops", most[0], most[1]));
  for (int side = 0; side < 2; side++) begin
    $display("[%0d] interleaved C(%0d) plays %0d ops on qubit %0d of its pair and none on the other",
             cycle, best[side], most[side], side + 1);
    job = rb2_job(351 + side, 8'h0F, 2, 2, '{1, 3, 30, 200});
    job.ilv_en = 1;
    job.ilv_idx = best[side];
    job.qmap = pair_qmap(side ? '{7, 0, 6, 1, 5, 2, 4, 3} : '{0, 1, 2, 3, 4, 5, 6, 7});
    push(job);
    wait_done(400000);

    // many fills from empty queues, each of which must reach the start
    job = rb2_job(353 + side, 8'h0F, 25, 10, '{12, 20});
    job.ilv_en = 1;
    job.ilv_idx = best[side];
    push(job);
    wait_done(1500000);
  end
  check(u_sb.shots_seen == 2 * (2 * 4 * 2 + 25 * 2 * 10), $sformatf(
        "%0d shots, expected %0d", u_sb.shots_seen, 2 * (2 * 4 * 2 + 25 * 2 * 10)));
  rb2_finish(0);
endtask

// RESET UNDER TWO-QUBIT TRAFFIC
// After each reset the calibration is written again and the next job must play exactly the
// model's beats, so no pair state may survive the reset.
task automatic test_rb2_reset();
  /*verilator no_inline_task*/
  job_desc_t job;
  int base;
  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 90;
  setup(default_cal());

  // during the gates
  job = rb2_job(361, 8'h0F, 2, 2, '{40, 80});
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen >= 3 && u_sb.state == 1 && u_sb.beat_index > 30, 200000)
  apply_reset(5);
  rb2_stall_base = u_awg.stall_cycles;
  write_cal_registers(default_cal());
  push(rb2_job(362, 8'h0F, 1, 2, '{5, 1}));
  wait_done(100000);

  // in the readout window, with active reset
  job = rb2_job(363, 8'h0F, 1, 3, '{10});
  job.reset_en = 1;
  base = u_sb.shots_seen;
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen >= base + 2 && u_plant.win_open && cycle >= u_plant.win_first + 3,
                100000)
  apply_reset(3);
  rb2_stall_base = u_awg.stall_cycles;
  write_cal_registers(default_cal());
  push(rb2_job(364, 8'h0F, 1, 1, '{3, 30}));
  wait_done(100000);

  // in the holdoff, with the next shot issued and its queues filled
  job = rb2_job(365, 8'h0F, 1, 4, '{25});
  base = u_sb.shots_seen;
  push(job);
  `JRB_WAIT_FOR(u_sb.shots_seen >= base + 2 && u_sb.state == 0 && !u_plant.win_open &&
                cycle > u_sb.last_end + 100, 100000)
  apply_reset(4);
  rb2_stall_base = u_awg.stall_cycles;
  write_cal_registers(default_cal());
  job = rb2_job(366, 8'h0F, 2, 2, '{1, 12});
  job.ilv_en = 1;
  job.ilv_idx = 6144;
  push(job);
  wait_done(200000);
  rb2_finish(0);
endtask

// RANDOM ABORTS AROUND TWO-QUBIT JOBS
// Mostly RB2 jobs, with RB1 and ASSIGN2 jobs between them, are pushed and aborted at random
// times, so the flush meets pair items in every stage.
function automatic job_desc_t random_abort_job(input int id);
  job_desc_t job;
  case ($urandom_range(0, 5))
    0: begin
      job = rb_job(id, $urandom_range(1, 255), $urandom_range(1, 3), $urandom_range(1, 2),
                   $urandom_range(1, 3));
      for (int i = 0; i < 16; i++) job.len[i] = $urandom_range(1, 12);
    end
    1: begin
      job = rb_job(id, $urandom_range(1, 15), 1, $urandom_range(1, 2), $urandom_range(1, 3));
      job.mode = 3;
    end
    default: begin
      job = random_rb2_job(id);
      for (int i = 0; i < int'(job.nlen); i++)
      if (job.len[i] > 100 && $urandom_range(0, 1)) job.len[i] = $urandom_range(1, 12);
    end
  endcase
  job.reset_en = $urandom_range(0, 1);
  return job;
endfunction

task automatic test_rb2_abort_random();
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] status;
  int rounds;
  int aborts;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
  u_sb.expect_survival = 1;
  setup(short_cal(40, $urandom_range(0, 3), 16));
  aborts = 0;
  for (int round = 0; round < rounds; round++) begin
    int jobs = $urandom_range(1, 5);
    u_res.ready_percent = $urandom_range(0, 3) == 0 ? 5 : 70;
    u_awg.ready_percent = $urandom_range(0, 2) == 0 ? 60 : 100;
    u_awg.cz_hold_max = $urandom_range(0, 1) ? 8 : 0;
    for (int j = 0; j < jobs; j++) begin
      u_axil.read_ok(REG_STATUS, status);
      if (status[3:1] >= 4) begin
        repeat ($urandom_range(50, 400)) @(posedge clk);
        continue;
      end
      job = random_abort_job($urandom_range(0, 255));
      if ($urandom_range(0, 7) == 0 && status[STATUS_BUSY] && !status[STATUS_ABORTING]) begin
        push_with_abort(job);
        aborts++;
      end else push(job);
      repeat ($urandom_range(0, 400)) @(posedge clk);
      if ($urandom_range(0, 1) == 0) begin
        abort_when_settled();
        aborts++;
      end
    end
    u_res.ready_percent = 70;
    wait_done(400000);
    check_idle($sformatf("round %0d", round));
  end
  $display("[%0d] %0d rounds, %0d aborts", cycle, rounds, aborts);
  check(aborts > 0, "no abort was drawn");
  u_axil.read_ok(REG_LATE_OPS, status);
  check(status == 0, $sformatf("LATE_OPS %0d at the end, expected 0", status));
endtask

// RESULT STREAM HELD UNDER TWO-QUBIT RB
// Four pairs end a block with every shot and write 8 record beats. A shot reserves 9 beats and
// the last counted one keeps its unused beat, so a seventh shot still finds 64 - 48 - 1 beats
// free and an eighth only 7, and exactly 7 shots run while the stream is held.
task automatic test_rb2_res_hold();
  /*verilator no_inline_task*/
  job_desc_t job;
  longint held_from;
  int stopped_at;
  setup(default_cal());
  u_sb.expect_survival = 1;
  u_res.hold_low = 1;
  job = rb2_job(371, 8'h0F, 4, 1, '{1, 3, 8, 2});
  push(job);
  held_from = cycle;
  while (cycle - held_from < 30000 && u_sb.shots_seen < 16) @(posedge clk);
  stopped_at = u_sb.shots_seen;
  check(stopped_at == 7, $sformatf("%0d shots ran with the result stream held, expected 7",
                                   stopped_at));
  repeat (3000) @(posedge clk);
  check(u_sb.shots_seen == stopped_at, "a shot started with the result FIFO full");
  $display("[%0d] releasing the result stream after %0d shots", cycle, u_sb.shots_seen);
  u_res.hold_low = 0;
  u_res.ready_percent = 40;
  wait_done(200000);
  check(u_res.records == 16 * 4 + 1, $sformatf(
        "%0d records, expected %0d", u_res.records, 16 * 4 + 1));
  rb2_finish(0);
endtask
