// ASSIGNMENT BANKS
// A long RB shot lets the queue fill with short assignment jobs, whose readouts then come as
// little as 5 cycles apart. Statistics has two matrix banks, so the third assignment job may
// not be fetched before the first has retired. Records are checked by the scoreboard.
localparam int BANK_JOBS = 5;  // the RB job and four assignment jobs
localparam int BANK_STATE_LATENCY = 14;  // last window beat to the states at statistics
localparam int BANK_HOLD_CYCLES = 400;

typedef struct {
  int tail_mask;    // group mask of the ASSIGN1 jobs behind the first one
  bit third_pairs;  // the third assignment job is ASSIGN2
  bit hold_stream;  // result stream held after the pushes
} bank_variant_t;

function automatic int bank_job_shots(input job_desc_t job);
  case (job.mode)
    2: return int'(job.nseq * job.shots) * 2;
    3: return int'(job.nseq * job.shots) * 4;
    default: return int'(job.nseq * job.nlen * job.shots);
  endcase
endfunction

// Record beats of an assignment job that completes, job-end record included.
function automatic int bank_record_beats(input job_desc_t job);
  int groups = $countones(job.mask);
  return (job.mode == 3 ? 7 : 3) * groups + 1;
endfunction

function automatic job_desc_t bank_assign_job(input int id, input int mode, input int mask);
  job_desc_t job = rb_job(id, mask, 1, 1, 1);
  job.mode = mode;
  return job;
endfunction

task automatic run_bank_variant(input int index, input bank_variant_t variant);
  /*verilator no_inline_task*/
  job_desc_t jobs[BANK_JOBS];
  int first_shot[BANK_JOBS];
  int last_shot[BANK_JOBS];
  int total_shots;
  longint shot_first[$];  // cycle each shot's first beat is first presented
  longint shot_meas[$];  // cycle of each shot's MEAS handshake
  int jobend_id[$];  // job-end records in handshake order
  longint jobend_cycle[$];
  logic [31:0] status;
  string label;
  int base_id;

  label = $sformatf("variant %0d (tail mask %02h", index, variant.tail_mask);
  if (variant.third_pairs) label = {label, ", third job ASSIGN2"};
  if (variant.hold_stream) label = {label, ", stream held"};
  label = {label, ")"};
  base_id = 160 + 8 * index;

  // JOBS
  jobs[0] = rb_job(base_id, 8'h01, 1, 1, 1);
  jobs[0].len[0] = 600;
  jobs[1] = bank_assign_job(base_id + 1, 3, 8'h0F);
  jobs[2] = bank_assign_job(base_id + 2, 2, variant.tail_mask);
  jobs[3] = variant.third_pairs ? bank_assign_job(base_id + 3, 3, 8'h0F) :
      bank_assign_job(base_id + 3, 2, variant.tail_mask);
  jobs[4] = bank_assign_job(base_id + 4, 2, variant.tail_mask);
  total_shots = 0;
  for (int j = 0; j < BANK_JOBS; j++) begin
    first_shot[j] = total_shots;
    total_shots += bank_job_shots(jobs[j]);
    last_shot[j] = total_shots - 1;
  end

  // port monitor
  fork
    begin
      bit in_packet = 0;
      bit at_header = 1;
      forever begin
        @(posedge clk);
        if (m_axis_awg_tvalid && !in_packet && m_axis_awg_tuser) shot_first.push_back(cycle);
        if (m_axis_awg_tvalid) in_packet = 1;
        if (m_axis_awg_tvalid && m_axis_awg_tready && m_axis_awg_tlast) begin
          shot_meas.push_back(cycle);
          in_packet = 0;
        end
        if (m_axis_res_tvalid && m_axis_res_tready) begin
          if (at_header && m_axis_res_tdata[63:60] == 4'd3) begin
            jobend_id.push_back(int'(m_axis_res_tdata[59:52]));
            jobend_cycle.push_back(cycle);
          end
          at_header = m_axis_res_tlast;
        end
      end
    end
  join_none

  // PUSHES
  // The last job is staged while the queue is full, so its PUSH follows the room at once.
  for (int j = 0; j < BANK_JOBS - 1; j++) push(jobs[j]);
  stage(jobs[BANK_JOBS-1]);
  do u_axil.read_ok(REG_STATUS, status); while (status[3:1] >= 4 && cycle < watchdog_limit);
  push_only(jobs[BANK_JOBS-1], RESP_OKAY);
  if (variant.hold_stream) begin
    u_res.hold_low = 1;
    repeat (BANK_HOLD_CYCLES) @(posedge clk);
    u_res.hold_low = 0;
  end
  wait_done(100000);
  disable fork;

  // SHOT COUNT
  check(shot_first.size() == total_shots && shot_meas.size() == total_shots, $sformatf(
        "%s: %0d shot starts and %0d MEAS beats, expected %0d",
        label,
        shot_first.size(),
        shot_meas.size(),
        total_shots
        ));
  if (shot_first.size() != total_shots || shot_meas.size() != total_shots) return;

  for (int j = 0; j < BANK_JOBS; j++)
    $display(
        "[%0d] %s: job %0d shots from cycle %0d, last MEAS at %0d",
        cycle,
        label,
        jobs[j].job_id,
        shot_first[first_shot[j]],
        shot_meas[last_shot[j]]
    );

  // FETCH RULE
  // The records of an assignment job are queued in the cycle after its last readout is counted
  // and leave the record queue one beat a cycle, and the job retires only after its job-end
  // beat is written. An assignment job two places later is fetched after that retirement, so
  // its first beat cannot come before this bound (RO_DELAY 0 and one beat, so T_L is T_M).
  for (int j = 3; j < BANK_JOBS; j++) begin
    longint start = shot_first[first_shot[j]];
    longint meas = shot_meas[last_shot[j-2]];
    int beats = bank_record_beats(jobs[j-2]);
    longint earliest = meas + BANK_STATE_LATENCY + beats;
    check(start >= earliest, $sformatf(
          "%s: job %0d started at %0d, job %0d retires after %0d (last MEAS %0d, %0d beats)",
          label,
          jobs[j].job_id,
          start,
          jobs[j-2].job_id,
          earliest,
          meas,
          beats
          ));
  end

  // The case needs the rule only if the second job had finished its shots while the first
  // job's records could still be in the record queue. With eight groups behind the first job
  // the two shots of the second job reserve 25 beats each, which do not fit beside the first
  // job's 29 in the 64-beat FIFO. Its second shot then waits for the first job's beats to leave
  // and the case is not reached.
  if (!variant.hold_stream && variant.tail_mask == 8'h01) begin
    longint meas = shot_meas[last_shot[2]];
    longint retire = shot_meas[last_shot[1]] + BANK_STATE_LATENCY + bank_record_beats(jobs[1]);
    check(meas < retire, $sformatf(
          "%s: job %0d ended its shots at %0d, after job %0d could retire at %0d",
          label,
          jobs[2].job_id,
          meas,
          jobs[1].job_id,
          retire
          ));
  end

  // Measured only, because the specification bounds neither the FIFO latency nor the time
  // from a fetch to the first beat.
  begin
    longint start = shot_first[first_shot[3]];
    int first_id = int'(jobs[1].job_id);
    int found = -1;
    foreach (jobend_id[i]) if (jobend_id[i] == first_id) found = i;
    check(found >= 0, $sformatf("%s: no job-end record of job %0d seen", label, first_id));
    if (found >= 0)
      $display(
          "[%0d] %s: job %0d started %0d cycles after job %0d's last MEAS and %0d after job %0d's job-end handshake",
          cycle,
          label,
          jobs[3].job_id,
          start - shot_meas[last_shot[2]],
          jobs[2].job_id,
          start - jobend_cycle[found],
          first_id
      );
  end
endtask

task automatic test_assign_banks();
  /*verilator no_inline_task*/
  cal_t value;
  bank_variant_t variants[5];
  value = default_cal();
  value.rep_delay = 0;
  value.settle = 0;
  value.ro_delay = 0;
  value.ro_beats = 1;
  value.dur_x180 = 4;
  setup(value);
  clear_errors();
  variants[0] = '{tail_mask: 8'h01, third_pairs: 0, hold_stream: 0};
  variants[1] = '{tail_mask: 8'h01, third_pairs: 0, hold_stream: 1};
  variants[2] = '{tail_mask: 8'hFF, third_pairs: 0, hold_stream: 0};
  variants[3] = '{tail_mask: 8'h01, third_pairs: 1, hold_stream: 0};
  variants[4] = '{tail_mask: 8'hFF, third_pairs: 0, hold_stream: 1};
  foreach (variants[i]) run_bank_variant(i, variants[i]);
endtask
