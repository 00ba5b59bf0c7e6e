// DECAY AND INTERLEAVED-RB FITS
// These tests write the result records, with the plant settings and the gate counts that the
// scripts in dv/analysis need, to the file named by +RECORD_DUMP.

localparam int C2_CZ = 6144;  // the two-qubit Clifford that is a lone CZ
localparam int C2_CZ_TABLEAU = 'h08629;  // X1 to X1 Z2, X2 to Z1 X2, signs 0
localparam int C1_X90 = 16;
localparam int OP_CODE_CZ = 4;

// pairs (3, 6), (0, 5), (7, 1) and (2, 4)
localparam int unsigned FIT_PAIR_QMAP = {3'd4, 3'd2, 3'd1, 3'd7, 3'd5, 3'd0, 3'd6, 3'd3};

function automatic cal_t fit_cal();
  cal_t value = default_cal();
  value.dur_x90 = 4;
  value.dur_x180 = 4;
  value.dur_cz = 4;
  value.ro_delay = 2;
  value.ro_beats = 8;
  value.rep_delay = 16;
  return value;
endfunction

function automatic int c1_pulses(input int idx);
  int decomposition = jrb_c1_dec(idx);
  return decomposition[13:12];
endfunction

function automatic int c2_op_count(input int idx, input int qubit, input int op);
  int decomposition = jrb_c2_dec(idx, qubit);
  int count = 0;
  for (int i = 0; i < decomposition[3:0]; i++)
  count += int'(((decomposition >> (4 + 3 * i)) & 7) == op);
  return count;
endfunction

// native gates of a two-qubit Clifford, a CZ counted once
function automatic int c2_gates(input int idx);
  int first = jrb_c2_dec(idx, 0);
  int second = jrb_c2_dec(idx, 1);
  return first[3:0] + second[3:0] - c2_op_count(idx, 0, OP_CODE_CZ);
endfunction

task automatic open_record_dump(input real rate, input real extra);
  /*verilator no_inline_task*/
  string path;
  if (!$value$plusargs("RECORD_DUMP=%s", path)) return;
  u_res.dump_fd = $fopen(path, "w");
  check(u_res.dump_fd != 0, $sformatf("cannot write %s", path));
  $fdisplay(u_res.dump_fd, "rate %.6f", rate);
  $fdisplay(u_res.dump_fd, "extra %.6f", extra);
endtask

// Pulses on each qubit and CZs of every two-qubit Clifford, as a histogram over the group.
task automatic dump_gate_classes();
  /*verilator no_inline_task*/
  int count[int];
  if (u_res.dump_fd == 0) return;
  for (int idx = 0; idx < 11520; idx++) begin
    int cz = c2_op_count(idx, 0, OP_CODE_CZ);
    int first = jrb_c2_dec(idx, 0);
    int second = jrb_c2_dec(idx, 1);
    int key = (first[3:0] - cz) * 256 + (second[3:0] - cz) * 16 + cz;
    check(cz == c2_op_count(idx, 1, OP_CODE_CZ), $sformatf("C(%0d): CZ counts differ", idx));
    count[key]++;
  end
  foreach (count[key]) begin
    $fdisplay(u_res.dump_fd, "class %0d %0d %0d %0d", key / 256, (key / 16) % 16, key % 16,
              count[key]);
  end
endtask

// Native gates each pair plays in every block, so the fit can tell the draw of sequences from
// the draw of errors.
task automatic dump_block_gates();
  /*verilator no_inline_task*/
  int seen = u_sb.shots_seen;
  forever begin
    @(posedge clk);
    if (u_sb.shots_seen == seen) continue;
    seen = u_sb.shots_seen;
    if (u_res.dump_fd == 0 || jrb_shot_num(u_sb.current.model) != 0) continue;
    for (int p = 0; p < 4; p++) begin
      int gates = 0;
      int length;
      if (!u_sb.current.desc.mask[p]) continue;
      for (int i = 0; i < jrb_shot_ncliff(u_sb.current.model, p); i++)
      gates += c2_gates(jrb_shot_cliff(u_sb.current.model, p, i));
      length = jrb_shot_length(u_sb.current.model);
      $fdisplay(u_res.dump_fd, "gates %0d %0d %0d %0d", u_sb.current.desc.job_id, length, p, gates);
    end
  end
endtask

function automatic chandle job_copy(input job_desc_t job);
  chandle model = jrb_job_new(
      int'(job.mode),
      int'(job.mask),
      job.qmap,
      int'(job.ilv_en),
      int'(job.ilv_idx),
      int'(job.reset_en),
      int'(job.job_id),
      int'(job.nlen),
      int'(job.nseq),
      int'(job.shots),
      job.seed_lo,
      job.seed_hi
  );
  for (int i = 0; i < 16; i++) jrb_job_set_len(model, i, int'(job.len[i]));
  jrb_job_set_dur(model, int'(cal.dur_x90), int'(cal.dur_x180), int'(cal.dur_cz));
  return model;
endfunction

// Runs one job to its end, with the interleaved gate marked in the plant when extra > 0.
task automatic run_fit_job(input job_desc_t job, input int lengths[$], input real extra,
                           input longint limit);
  /*verilator no_inline_task*/
  longint marked_before = u_plant.extra_marked;
  longint expected_marks = 0;
  int gates;
  job.nlen = lengths.size();
  foreach (lengths[i]) begin
    job.len[i] = lengths[i];
    expected_marks += longint'(lengths[i]) * job.nseq * job.shots * $countones(job.mask);
  end
  gates = job.mode == 1 ? c2_gates(job.ilv_idx) : c1_pulses(job.ilv_idx);
  if (u_res.dump_fd != 0) begin
    $fdisplay(u_res.dump_fd, "job %0d mode %0d ilv %0d gate %0d gates %0d", job.job_id, job.mode,
              job.ilv_en, job.ilv_idx, gates);
  end
  if (extra > 0.0)
    u_plant.set_extra(job_copy(job), int'(job.mode), int'(job.mask), job.qmap, extra);
  else u_plant.set_extra(null, 0, 0, 0, 0.0);
  push(job);
  wait_done(limit);
  if (extra > 0.0)
    check(u_plant.extra_marked - marked_before == expected_marks, $sformatf(
          "job %0d: %0d ops of the interleaved gate marked, expected %0d",
          job.job_id,
          u_plant.extra_marked - marked_before,
          expected_marks
          ));
  u_plant.set_extra(null, 0, 0, 0, 0.0);
endtask

// TWO-QUBIT DECAY
task automatic test_rb2_decay();
  /*verilator no_inline_task*/
  job_desc_t job;
  real rate;
  int lengths[$] = '{1, 3, 6, 10, 15, 22, 32, 45};
  if (!$value$plusargs("RATE=%f", rate)) rate = 0.01;
  u_res.ready_percent = 90;
  u_awg.ready_percent = 98;
  setup(fit_cal());
  open_record_dump(rate, 0.0);
  dump_gate_classes();
  u_plant.set_rate(rate);
  job = rb_job(241, 4'hF, 1, 60, 50);
  job.mode = 1;
  job.qmap = FIT_PAIR_QMAP;
  fork
    dump_block_gates();
  join_none
  run_fit_job(job, lengths, 0.0, 40000000);
  disable fork;
  check(u_plant.injected() > 0, "noisy plant injected no error");
  check(u_res.records == lengths.size() * 60 * 4 + 1, $sformatf("%0d records", u_res.records));
endtask

// INTERLEAVED X90 WITH EXTRA ERROR, SINGLE-QUBIT RB
task automatic test_irb1_extra();
  /*verilator no_inline_task*/
  job_desc_t job;
  real rate;
  real extra;
  int reference[$] = '{1, 8, 18, 30, 45, 65, 90};
  int interleaved[$] = '{1, 2, 4, 6, 9, 12, 16};
  if (!$value$plusargs("RATE=%f", rate)) rate = 0.02;
  if (!$value$plusargs("EXTRA=%f", extra)) extra = 0.08;
  u_res.ready_percent = 90;
  u_awg.ready_percent = 98;
  setup(fit_cal());
  open_record_dump(rate, extra);
  u_plant.set_rate(rate);
  job = rb_job(251, 8'hFF, 1, 60, 50);
  run_fit_job(job, reference, 0.0, 40000000);
  job = rb_job(252, 8'hFF, 1, 120, 50);
  job.ilv_en = 1;
  job.ilv_idx = C1_X90;
  run_fit_job(job, interleaved, extra, 40000000);
  check(u_plant.extra_injected() > 0, "no extra error injected on the interleaved gate");
  check(u_res.records == 7 * 180 * 8 + 2, $sformatf("%0d records", u_res.records));
endtask

// INTERLEAVED CZ WITH EXTRA ERROR, TWO-QUBIT RB
// The reference decay is the one of top_rb2_decay, run at the same rate.
task automatic test_irb2_cz();
  /*verilator no_inline_task*/
  job_desc_t job;
  real rate;
  real extra;
  int interleaved[$] = '{1, 2, 4, 6, 9, 13, 18};
  if (!$value$plusargs("RATE=%f", rate)) rate = 0.01;
  if (!$value$plusargs("EXTRA=%f", extra)) extra = 0.1;
  u_res.ready_percent = 90;
  u_awg.ready_percent = 98;
  setup(fit_cal());
  open_record_dump(rate, extra);
  u_plant.set_rate(rate);
  check(jrb_c2_to_tab(C2_CZ) == C2_CZ_TABLEAU, $sformatf("C(%0d) is not the CZ", C2_CZ));
  check(c2_gates(C2_CZ) == 1 && c2_op_count(C2_CZ, 0, OP_CODE_CZ) == 1, $sformatf(
        "C(%0d) is not played as a lone CZ", C2_CZ));
  job = rb_job(245, 4'hF, 1, 120, 50);
  job.mode = 1;
  job.qmap = FIT_PAIR_QMAP;
  job.ilv_en = 1;
  job.ilv_idx = C2_CZ;
  run_fit_job(job, interleaved, extra, 40000000);
  check(u_plant.extra_injected() > 0, "no extra error injected on the interleaved gate");
  check(u_res.records == interleaved.size() * 120 * 4 + 1, $sformatf("%0d records", u_res.records));
endtask
