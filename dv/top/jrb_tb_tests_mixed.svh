// MIXED-MODE QUEUE
localparam int MIXED_ROUNDS = 4;

// The first job of a round has three sequences (rounds in assignment jobs), so that it still
// runs when the last job has been staged.
function automatic job_desc_t mixed_job(input int id, input int mode, input int round,
                                        input bit first);
  job_desc_t job;
  bit pairs = mode == 1 || mode == 3;
  job = rb_job(id, pairs ? 8'h0F : 8'hFF, 2, first ? 3 : 1, 2);
  job.mode = mode;
  job.reset_en = (id + round) % 2;
  if (round == 1) begin
    job.mask = pairs ? 8'h05 : 8'h5A;
    job.qmap = {8'h00, 3'd3, 3'd7, 3'd2, 3'd6, 3'd1, 3'd5, 3'd0, 3'd4};
  end
  if (mode <= 1 && round == 2) begin
    job.ilv_en  = 1;
    job.ilv_idx = (mode == 1) ? $urandom_range(0, 11519) : $urandom_range(0, 23);
  end
  if (mode >= 2) job.shots = 1 + mode % 2;
  return job;
endfunction

function automatic int mixed_shots(input job_desc_t job);
  case (job.mode)
    0, 1: return job.nseq * job.nlen * job.shots;
    2: return job.nseq * 2 * job.shots;
    default: return job.nseq * 4 * job.shots;
  endcase
endfunction

// Each round queues one job of each mode, and the four orders make each mode follow each
// other mode once. With TREADY high, the result stream ready and delays of at
// least 128 cycles, the scoreboard requires every shot to start exactly at its end event plus
// the delay, the first shot of each job included. The last job of a round is pushed in window
// beat 3 of the first job's last shot, so that window straddles the change to the next job
// while a job is being queued.
task automatic test_mixed_modes();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t jobs[4];
  int modes[MIXED_ROUNDS][4] = '{'{0, 1, 2, 3}, '{1, 3, 0, 2}, '{2, 0, 3, 1}, '{3, 2, 1, 0}};
  int expected_shots;
  int shots_before;
  string label;
  value = default_cal();
  value.rep_delay = 128;
  value.settle = 130;
  u_sb.exact_start = 1;
  u_sb.expect_survival = 1;
  setup(value);
  for (int round = 0; round < MIXED_ROUNDS; round++) begin
    label = $sformatf("round %0d", round);
    shots_before = u_sb.shots_seen;
    expected_shots = 0;
    foreach (jobs[j]) begin
      jobs[j] = mixed_job(20 * round + j + 1, modes[round][j], round, j == 0);
      expected_shots += mixed_shots(jobs[j]);
    end
    for (int j = 0; j < 3; j++) push(jobs[j]);

    // the fourth push lands in the window of the first job's last shot
    stage(jobs[3]);
    `JRB_WAIT_FOR(u_sb.state == 1 && u_sb.current.desc.job_id == jobs[0].job_id &&
                  u_sb.current_done, 200000)
    await_window_beat(3);
    await_write_slot(u_plant.win_first + 3, label);
    push_only(jobs[3], RESP_OKAY);
    u_axil.random_order = 1;
    check(u_axil.b_cycle == u_plant.win_first + 3 && u_plant.win_open &&
          u_sb.current.desc.job_id == jobs[0].job_id, $sformatf(
          "%s: the fourth push did not land in the last window of job %0d", label,
          jobs[0].job_id));

    wait_done(400000);
    check(u_sb.shots_seen - shots_before == expected_shots, $sformatf(
          "%s: %0d shots, expected %0d", label, u_sb.shots_seen - shots_before, expected_shots));
    check_idle(label);
  end
endtask
