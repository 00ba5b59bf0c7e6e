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

// Every RB2 test ends here: no late op, and no error bit beyond those the test expects.
task automatic rb2_finish(input logic [31:0] expected_err);
  logic [31:0] value;
  u_axil.read_ok(REG_LATE_OPS, value);
  check(value == 0, $sformatf("LATE_OPS %0d at the end, expected 0", value));
  u_axil.read_ok(REG_ERR, value);
  check(value == expected_err, $sformatf("ERR 0x%0h at the end, expected 0x%0h", value,
                                         expected_err));
  u_axil.read_ok(REG_AWG_STALLS, value);
  check(value == u_awg.stall_cycles, $sformatf(
        "AWG_STALLS %0d, the bench counted %0d", value, u_awg.stall_cycles));
  check(u_sb.beats_checked > 0 && u_sb.records_checked > 0, "no beat or record was compared");
endtask

// The recovery the model plays must be the one of the separate recovery routine.
int rb2_recoveries;

task automatic watch_recoveries();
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

// The interleaved gate is CZ itself, so every interleaved copy plays at least one CZ.
task automatic test_rb2_ilv_cz();
  job_desc_t job;
  int cz_index;
  int entry;
  int baseline[8][8];
  int qubit[8] = '{2, 6, 0, 5, 7, 1, 4, 3};
  int lengths[$] = '{1, 2, 9, 33};
  int interleaved;
  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 90;
  setup(default_cal());
  clear_errors();
  cz_index = jrb_c2_from_tab(9 | 2 << 4 | 6 << 8 | 8 << 12);
  check(cz_index > 0 && cz_index < 11520, $sformatf("CZ converts to index %0d", cz_index));
  entry = jrb_c2_emit(cz_index >> 4);
  check(entry >= 0 && entry[1:0] >= 1, $sformatf(
        "CZ (index %0d) is emitted with %0d CZs", cz_index, entry[1:0]));
  $display("[%0d] interleaved CZ is index %0d, emission entry 0x%0h", cycle, cz_index, entry);
  job = rb2_job(271, 8'h0F, 2, 2, lengths);
  job.ilv_en = 1;
  job.ilv_idx = cz_index;
  job.qmap = pair_qmap(qubit);
  baseline = u_plant.cz_count;
  push(job);
  wait_done(400000);
  interleaved = 0;
  foreach (lengths[i]) interleaved += 2 * 2 * lengths[i];
  for (int p = 0; p < 4; p++) begin
    int count = u_plant.cz_total(qubit[2*p], qubit[2*p+1]) -
        (qubit[2*p] < qubit[2*p+1] ? baseline[qubit[2*p]][qubit[2*p+1]] :
                                     baseline[qubit[2*p+1]][qubit[2*p]]);
    check(count >= interleaved, $sformatf(
          "pair %0d played %0d CZs, fewer than its %0d interleaved CZs", p, count, interleaved));
  end
  check_cz_pairs(baseline, qubit, 8'h0F, "interleaved CZ");
  check(u_sb.shots_survived_all == u_sb.shots_seen, $sformatf(
        "%0d of %0d shots read all ground", u_sb.shots_survived_all, u_sb.shots_seen));
  rb2_finish(0);
endtask

// REJECTION BOUNDARY
// In each two-qubit case of the list the pair's first word holds 11,519 and 11,520, in either
// order, so the block starts with C(11519) whether the rejected candidate comes first or last.
task automatic test_rb2_rejection_boundary();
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
