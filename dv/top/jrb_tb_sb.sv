module jrb_tb_sb
  import jrb_tb_pkg::*;
  import jrb_model_dpi::*;
(
    input logic          clk,
    input logic          rst_n,
    input longint        cycle,
    input logic          awg_tvalid,
    input logic          awg_tready,
    input logic   [63:0] awg_tdata,
    input logic          awg_tuser,
    input logic          awg_tlast,
    input logic          ro_done,
    input logic          ro_invalid,
    input logic   [ 7:0] ro_states,
    input logic   [ 7:0] ro_mask,
    input longint        ro_meas_cycle,
    input longint        ro_last_cycle
);

  typedef enum int {
    SHOT_IDLE,
    SHOT_BEATS,
    SHOT_READOUT,
    SHOT_RESET
  } shot_state_e;

  typedef struct {
    chandle    model;
    job_desc_t desc;
    longint    push_cycle;
    bit        idle_at_push;
  } job_entry_t;

  typedef struct {
    longint unsigned data;
    bit              last;
  } rec_beat_t;

  // JOBS AND SHOTS
  job_entry_t jobs[$];
  job_entry_t current;
  bit current_done;  // the current shot was its job's last
  shot_state_e state;
  int beat_index;
  int beat_count;
  int product[8];
  int pair_product[4];
  int pair_single[2][24];  // C(i) on the first or second qubit of a pair
  int pair_cz;
  bit pair_ready;
  logic [7:0] shot_qubits;
  bit shot_invalid;
  logic [7:0] shot_states;
  longint window_last;
  longint shot_start_cycle;

  // HOLDOFF
  cal_t cal;
  longint last_end;
  bit last_end_settle;
  bit exact_start;

  // ABORT
  longint abort_cycle;
  bit abort_pending;
  int abort_jobs;  // jobs known when the abort was written

  // RECORDS
  rec_beat_t expected_records[$];
  rec_beat_t received_records[$];

  // PACKET PROTOCOL
  bit in_packet;
  bit stalled;
  logic [63:0] stalled_data;
  logic stalled_user;
  logic stalled_last;

  // RESULTS
  int errors;
  int shots_seen;
  int shots_valid;
  int shots_survived_all;
  int reset_beats_seen;
  int beats_checked;
  int records_checked;
  int feedback_min;
  int feedback_max;
  bit expect_survival;  // noise-free plant: every valid RB readout is all ground
  bit verbose;

  initial begin
    state = SHOT_IDLE;
    errors = 0;
    shots_seen = 0;
    shots_valid = 0;
    shots_survived_all = 0;
    reset_beats_seen = 0;
    beats_checked = 0;
    records_checked = 0;
    feedback_min = 1 << 30;
    feedback_max = -1;
    last_end = 0;
    last_end_settle = 0;
    abort_cycle = -1;
    abort_pending = 0;
    exact_start = 0;
    expect_survival = 0;
    in_packet = 0;
    stalled = 0;
    verbose = 0;
    pair_ready = 0;
    cal.dur_x90 = 8;
    cal.dur_x180 = 8;
    cal.dur_cz = 16;
    cal.ro_delay = 64;
    cal.ro_beats = 600;
    cal.rep_delay = 166667;
    cal.settle = 100;
  end

  function automatic void fail(input string what);
    $error("scoreboard: cycle %0d: %s", cycle, what);
    errors++;
    if (errors > 40) begin
      $display("TEST FAILED: too many scoreboard errors");
      $finish;
    end
  endfunction

  // JOB LIST
  function automatic void add_job(input job_desc_t desc, input longint push_cycle);
    job_entry_t entry;
    entry.model = jrb_job_new(
        int'(desc.mode),
        int'(desc.mask),
        desc.qmap,
        int'(desc.ilv_en),
        int'(desc.ilv_idx),
        int'(desc.reset_en),
        int'(desc.job_id),
        int'(desc.nlen),
        int'(desc.nseq),
        int'(desc.shots),
        desc.seed_lo,
        desc.seed_hi
    );
    for (int i = 0; i < 16; i++) jrb_job_set_len(entry.model, i, int'(desc.len[i]));
    jrb_job_set_dur(entry.model, int'(cal.dur_x90), int'(cal.dur_x180), int'(cal.dur_cz));
    if (jrb_job_bad(entry.model)) fail("job accepted by the design but refused by the model");
    entry.desc = desc;
    entry.push_cycle = push_cycle;
    entry.idle_at_push = (jobs.size() == 0) && (state == SHOT_IDLE);
    jobs.push_back(entry);
  endfunction

  // Model's verdict on a descriptor, for the refusal test.
  function automatic bit model_refuses(input job_desc_t desc);
    chandle model;
    bit bad;
    model = jrb_job_new(
        int'(desc.mode),
        int'(desc.mask),
        desc.qmap,
        int'(desc.ilv_en),
        int'(desc.ilv_idx),
        int'(desc.reset_en),
        int'(desc.job_id),
        int'(desc.nlen),
        int'(desc.nseq),
        int'(desc.shots),
        desc.seed_lo,
        desc.seed_hi
    );
    for (int i = 0; i < 16; i++) jrb_job_set_len(model, i, int'(desc.len[i]));
    bad = jrb_job_bad(model) != 0;
    jrb_job_free(model);
    return bad;
  endfunction

  function automatic bit idle();
    return jobs.size() == 0 && state == SHOT_IDLE && !abort_pending;
  endfunction

  // RECORDS
  function automatic void drain_model(input chandle model);
    rec_beat_t beat;
    int last;
    while (jrb_rec_pending(
        model
    ) > 0) begin
      beat.data = longint'(jrb_rec_pop(model, last));
      beat.last = last == 1;
      expected_records.push_back(beat);
    end
    compare_records();
  endfunction

  function automatic string describe(input longint unsigned data);
    case (data[63:60])
      4'd1:
      return $sformatf(
          "block job %0d group %0d aborted %0d seq %0d len_idx %0d len %0d shots %0d",
          data[59:52],
          data[51:49],
          data[48],
          data[47:40],
          data[39:36],
          data[28:16],
          data[15:0]
      );
      4'd2:
      return $sformatf(
          "assign job %0d group %0d aborted %0d missed %0d",
          data[59:52],
          data[51:49],
          data[48],
          data[47:40]
      );
      4'd3:
      return $sformatf(
          "job-end job %0d status %0d shots %0d", data[59:52], data[51:48], data[31:0]
      );
      default: return $sformatf("raw %016h", data);
    endcase
  endfunction

  function automatic void compare_records();
    rec_beat_t want;
    rec_beat_t got;
    while (expected_records.size() > 0 && received_records.size() > 0) begin
      want = expected_records.pop_front();
      got  = received_records.pop_front();
      records_checked++;
      if (verbose && got.data[63:60] != 0) $display("[%0d] record %s", cycle, describe(got.data));
      if (want.data !== got.data || want.last !== got.last)
        fail($sformatf(
             "record beat %0d: expected %016h last %0d (%s), seen %016h last %0d (%s)",
             records_checked,
             want.data,
             want.last,
             describe(
                 want.data
             ),
             got.data,
             got.last,
             describe(
                 got.data
             )
             ));
    end
  endfunction

  function automatic void record_beat(input longint unsigned data, input bit last);
    rec_beat_t beat;
    beat.data = data;
    beat.last = last;
    received_records.push_back(beat);
    if (expected_records.size() == 0 && received_records.size() > 64)
      fail("records arrive that the model does not expect");
    compare_records();
  endfunction

  // ABORT
  function automatic void note_abort(input longint at_cycle);
    abort_cycle = at_cycle;
    if (at_cycle > last_end) begin
      last_end = at_cycle;
      last_end_settle = 0;
    end
    if (!abort_pending) begin
      abort_pending = 1;
      abort_jobs = jobs.size();
    end
    if (state == SHOT_IDLE) finish_abort();
  endfunction

  // The running job gets its partial records, every other known job a bare job-end record.
  function automatic void finish_abort();
    job_entry_t entry;
    for (int i = 0; i < abort_jobs; i++) begin
      entry = jobs.pop_front();
      if (jrb_job_shots_started(entry.model) > 0) begin
        jrb_job_abort(entry.model);
        drain_model(entry.model);
      end else begin
        rec_beat_t beat;
        beat.data = longint'(jrb_jobend_beat(int'(entry.desc.job_id), 1, 0));
        beat.last = 1;
        expected_records.push_back(beat);
        compare_records();
      end
      jrb_job_free(entry.model);
    end
    abort_pending = 0;
    abort_jobs = 0;
  endfunction

  // RESET
  function automatic void reset_discard();
    compare_records();
    foreach (jobs[i]) jrb_job_free(jobs[i].model);
    jobs.delete();
    if (state != SHOT_IDLE && current_done) jrb_job_free(current.model);
    state = SHOT_IDLE;
    expected_records.delete();
    received_records.delete();
    abort_pending = 0;
    abort_jobs = 0;
    abort_cycle = -1;
    in_packet = 0;
    stalled = 0;
  endfunction

  // SINGLE-QUBIT PRODUCT OF OBSERVED SLOTS
  function automatic int native_index(input int op);
    case (op)
      1: return 16;  // X90 is C(16)
      2: return 8;  // Y90 is C(8)
      3: return 4;  // X180 is C(4)
      default: return 0;
    endcase
  endfunction

  function automatic void fold_beat(input logic [63:0] data);
    for (int q = 0; q < 8; q++) begin
      logic [2:0] op;
      logic [1:0] vz;
      op = data[8*q+:3];
      vz = data[8*q+3+:2];
      if (op == 3'd0) continue;
      product[q] = jrb_c1_mul(int'(vz), product[q]);
      if (op != 3'd5) product[q] = jrb_c1_mul(native_index(int'(op)), product[q]);
    end
  endfunction

  function automatic logic [7:0] enabled_qubits(input job_desc_t desc);
    logic [7:0] qubits = '0;
    for (int g = 0; g < 8; g++) begin
      if ((desc.mode == 1 || desc.mode == 3) && g >= 4) continue;
      if (desc.mask[g]) begin
        if (desc.mode == 1 || desc.mode == 3) begin
          qubits[(desc.qmap>>(3*(2*g)))&7]   = 1;
          qubits[(desc.qmap>>(3*(2*g+1)))&7] = 1;
        end else qubits[(desc.qmap>>(3*g))&7] = 1;
      end
    end
    return qubits;
  endfunction

  // TWO-QUBIT PRODUCT OF OBSERVED SLOTS
  // Each pair folds its played slots into a two-qubit index, so a shot ends on index 0 only
  // when the sequence and its recovery cancel exactly.
  function automatic int pack_single(input int qubit, input int index);
    int one;
    int column[4];
    int signs;
    one = jrb_c1_to_tab(index);
    column = '{1, 2, 4, 8};
    column[2*qubit] = (one & 3) << (2 * qubit);
    column[2*qubit+1] = ((one >> 3) & 3) << (2 * qubit);
    signs = (((one >> 2) & 1) | (((one >> 5) & 1) << 1)) << (2 * qubit);
    return column[0] | column[1] << 4 | column[2] << 8 | column[3] << 12 | signs << 16;
  endfunction

  function automatic void pair_tables();
    if (pair_ready) return;
    for (int qubit = 0; qubit < 2; qubit++)
      for (int i = 0; i < 24; i++) pair_single[qubit][i] = jrb_c2_from_tab(pack_single(qubit, i));

    // X1 to X1 Z2, X2 to Z1 X2
    pair_cz = jrb_c2_from_tab(9 | 2 << 4 | 6 << 8 | 8 << 12);
    if (pair_single[0][0] != 0 || pair_single[1][0] != 0 || pair_cz < 0)
      fail("two-qubit tables of the native ops do not convert");
    pair_ready = 1;
  endfunction

  function automatic int pair_qubit(input int pair, input int which);
    return int'((current.desc.qmap >> (3 * (2 * pair + which))) & 7);
  endfunction

  function automatic void fold_pairs(input logic [63:0] data);
    for (int p = 0; p < 4; p++) begin
      int qubit[2];
      logic [7:0] slot[2];
      if (!current.desc.mask[p]) continue;
      qubit[0] = pair_qubit(p, 0);
      qubit[1] = pair_qubit(p, 1);
      slot[0] = data[8*qubit[0]+:8];
      slot[1] = data[8*qubit[1]+:8];
      if (slot[0] == 0 && slot[1] == 0) continue;
      for (int i = 0; i < 2; i++) begin
        if (slot[i][4:3] != 0)
          pair_product[p] = jrb_c2_mul(pair_single[i][slot[i][4:3]], pair_product[p]);
        if (slot[i][2:0] != 3'd4 && slot[i][7:5] != 0)
          fail($sformatf(
               "shot %0d beat %0d: qubit %0d plays op %0d with partner %0d",
               shots_seen,
               beat_index,
               qubit[i],
               slot[i][2:0],
               slot[i][7:5]
               ));
      end
      if (slot[0][2:0] == 3'd4 || slot[1][2:0] == 3'd4) begin
        if (slot[0][2:0] != 3'd4 || slot[1][2:0] != 3'd4 || slot[0][7:5] != 3'(qubit[1]) ||
            slot[1][7:5] != 3'(qubit[0]))
          fail($sformatf(
               "shot %0d beat %0d: pair %0d (%0d, %0d) slots %02h %02h are no CZ of the pair",
               shots_seen,
               beat_index,
               p,
               qubit[0],
               qubit[1],
               slot[0],
               slot[1]
               ));
        pair_product[p] = jrb_c2_mul(pair_cz, pair_product[p]);
      end else
        for (int i = 0; i < 2; i++)
        if (slot[i][2:0] != 0 && slot[i][2:0] != 3'd5)
          pair_product[p] = jrb_c2_mul(
              pair_single[i][native_index(int'(slot[i][2:0]))], pair_product[p]
          );
    end
  endfunction

  // SHOT START
  function automatic void shot_start();
    longint earliest;
    longint delay;
    if (state != SHOT_IDLE) begin
      fail($sformatf("TUSER beat presented while the previous shot is in state %s", state.name()));
      return;
    end
    if (abort_pending) begin
      fail($sformatf(
           "shot started at cycle %0d after the abort took effect at %0d", cycle, abort_cycle));
      state = SHOT_BEATS;
      beat_count = -1;
      return;
    end
    while (jobs.size() > 0) begin
      if (jrb_job_next_shot(jobs[0].model)) break;
      fail("job left in the list without shots");
      jrb_job_free(jobs[0].model);
      void'(jobs.pop_front());
    end
    if (jobs.size() == 0) begin
      fail("shot started while the model expects none");
      state = SHOT_BEATS;
      beat_count = -1;
      return;
    end

    // holdoff
    delay = last_end_settle ? longint'(cal.settle) : longint'(cal.rep_delay);
    earliest = last_end + delay;
    if (cycle < earliest)
      fail($sformatf(
           "shot started at cycle %0d, holdoff allows %0d (end event %0d + %0d)",
           cycle,
           earliest,
           last_end,
           delay
           ));
    if (exact_start) begin
      if (jobs[0].idle_at_push && jrb_shot_num(
              jobs[0].model
          ) == 0 && jrb_job_shots_started(
              jobs[0].model
          ) == 1) begin
        longint latest = jobs[0].push_cycle + 128 > earliest ? jobs[0].push_cycle + 128 : earliest;
        if (cycle > latest)
          fail($sformatf(
               "first shot at cycle %0d, later than %0d (push %0d)",
               cycle,
               latest,
               jobs[0].push_cycle
               ));
      end else if (cycle != earliest)
        fail($sformatf("shot started at cycle %0d, expected exactly %0d", cycle, earliest));
    end

    current = jobs[0];
    current_done = jrb_shot_last_job(current.model) != 0;
    if (current_done) void'(jobs.pop_front());
    state = SHOT_BEATS;
    beat_index = 0;
    beat_count = jrb_shot_beats(current.model);
    shot_qubits = enabled_qubits(current.desc);
    shot_start_cycle = cycle;
    shots_seen++;
    for (int q = 0; q < 8; q++) product[q] = 0;
    for (int p = 0; p < 4; p++) pair_product[p] = 0;
    if (current.desc.mode == 1) pair_tables();
    if (verbose)
      $display(
          "[%0d] shot %0d job %0d seq %0d len_idx %0d shot %0d, %0d beats",
          cycle,
          shots_seen,
          current.desc.job_id,
          jrb_shot_seq(
              current.model
          ),
          jrb_shot_len_idx(
              current.model
          ),
          jrb_shot_num(
              current.model
          ),
          beat_count
      );
  endfunction

  // SHOT BEAT
  function automatic void shot_beat();
    longint unsigned want;
    if (beat_count < 0) begin
      if (awg_tlast) state = SHOT_IDLE;
      return;
    end
    want = longint'(jrb_shot_beat(current.model, beat_index));
    beats_checked++;
    if (awg_tdata !== want[63:0] || awg_tuser !== 1'(jrb_shot_tuser(
            current.model, beat_index
        )) || awg_tlast !== 1'(jrb_shot_tlast(
            current.model, beat_index
        )))
      fail($sformatf(
           "job %0d shot %0d beat %0d: expected %016h user %0d last %0d, seen %016h user %0d last %0d",
           current.desc.job_id,
           shots_seen,
           beat_index,
           want,
           jrb_shot_tuser(
               current.model, beat_index
           ),
           jrb_shot_tlast(
               current.model, beat_index
           ),
           awg_tdata,
           awg_tuser,
           awg_tlast
           ));
    fold_beat(awg_tdata);
    if (current.desc.mode == 1) fold_pairs(awg_tdata);
    beat_index++;
    if (awg_tlast) begin
      if (beat_index != beat_count)
        fail($sformatf(
             "shot %0d ended after %0d beats, expected %0d", shots_seen, beat_index, beat_count));
      if (current.desc.mode == 0)
        for (int q = 0; q < 8; q++)
        if (shot_qubits[q] && product[q] != 0)
          fail($sformatf(
               "shot %0d qubit %0d: played beats compose to C(%0d), not identity",
               shots_seen,
               q,
               product[q]
               ));
      if (current.desc.mode == 1)
        for (int p = 0; p < 4; p++)
        if (current.desc.mask[p] && pair_product[p] != 0)
          fail($sformatf(
               "shot %0d pair %0d: played beats compose to two-qubit C(%0d), not identity",
               shots_seen,
               p,
               pair_product[p]
               ));
      state = SHOT_READOUT;
    end
  endfunction

  // READOUT
  function automatic void readout();
    if (state != SHOT_READOUT) begin
      fail($sformatf("readout reported in state %s", state.name()));
      return;
    end
    if (ro_mask !== shot_qubits)
      fail($sformatf("MEAS on qubits %08b, expected %08b", ro_mask, shot_qubits));
    shot_invalid = ro_invalid;
    shot_states  = ro_states;
    window_last  = ro_last_cycle;
    if (!ro_invalid) begin
      shots_valid++;
      if (ro_states == 0) shots_survived_all++;
      if (expect_survival && current.desc.mode <= 1 && ro_states != 0)
        fail($sformatf("noise-free RB shot %0d read %08b, expected ground", shots_seen, ro_states));
    end
    jrb_shot_result(current.model, int'(ro_invalid), int'(ro_states));
    drain_model(current.model);
    if (current.desc.reset_en) begin
      state = SHOT_RESET;
    end else begin
      if (abort_pending && abort_cycle >= ro_meas_cycle && abort_cycle <= ro_last_cycle)
        ;  // forced close, the abort is the end event
      else if (ro_last_cycle + 1 > last_end) begin
        last_end = ro_last_cycle + 1;
        last_end_settle = 0;
      end
      shot_end();
    end
  endfunction

  function automatic void shot_end();
    state = SHOT_IDLE;
    if (abort_pending) finish_abort();
    if (current_done) jrb_job_free(current.model);
  endfunction

  // RESET BEAT
  function automatic void reset_presented();
    int latency;
    if (state != SHOT_RESET) begin
      fail($sformatf("reset beat presented in state %s", state.name()));
      return;
    end
    latency = int'(cycle - window_last);
    if (latency < feedback_min) feedback_min = latency;
    if (latency > feedback_max) feedback_max = latency;
    if (latency != 24 && !(shot_invalid && abort_pending))
      fail($sformatf(
           "reset beat presented %0d cycles after the last window beat, expected 24", latency));
  endfunction

  function automatic void reset_beat();
    longint unsigned want;
    want = longint'(jrb_reset_beat(current.model, int'(shot_invalid), int'(shot_states)));
    beats_checked++;
    if (shot_invalid && awg_tdata !== 64'h0)
      fail($sformatf(
           "reset beat of shot %0d after an invalid readout holds %016h, not NOP",
           shots_seen,
           awg_tdata
           ));
    reset_beats_seen++;
    if (awg_tdata !== want[63:0] || awg_tuser !== 1'b0 || awg_tlast !== 1'b1)
      fail($sformatf(
           "reset beat of shot %0d: expected %016h, seen %016h user %0d last %0d (states %08b invalid %0d)",
           shots_seen,
           want,
           awg_tdata,
           awg_tuser,
           awg_tlast,
           shot_states,
           shot_invalid
           ));
    last_end = cycle + longint'(cal.dur_x180);
    last_end_settle = !shot_invalid;
    shot_end();
  endfunction

  // AWG SAMPLING
  always @(posedge clk) begin
    if (!rst_n) begin
      if (awg_tvalid) fail("AWG TVALID high in reset");
      if (state != SHOT_IDLE || jobs.size() > 0 || expected_records.size() > 0) reset_discard();
      last_end = cycle + 1;
      last_end_settle = 0;
    end else begin
      if (ro_done) readout();

      // stability while stalled
      if (stalled) begin
        if (!awg_tvalid || awg_tdata !== stalled_data || awg_tuser !== stalled_user ||
            awg_tlast !== stalled_last)
          fail("AWG beat changed or withdrawn while stalled");
      end
      stalled = awg_tvalid && !awg_tready;
      stalled_data = awg_tdata;
      stalled_user = awg_tuser;
      stalled_last = awg_tlast;

      // packet start
      if (awg_tvalid && !in_packet) begin
        in_packet = 1;
        if (awg_tuser) shot_start();
        else if (awg_tlast) reset_presented();
        else fail("AWG packet starts without TUSER and is no reset beat");
      end else if (!awg_tvalid && in_packet) fail("AWG TVALID dropped inside a packet");

      // accepted beat
      if (awg_tvalid && awg_tready) begin
        if (state == SHOT_BEATS) shot_beat();
        else if (state == SHOT_RESET) reset_beat();
        else fail($sformatf("AWG beat %016h accepted in state %s", awg_tdata, state.name()));
        if (awg_tlast) in_packet = 0;
      end
    end
  end

  // END OF TEST
  function automatic void final_check();
    compare_records();
    if (state != SHOT_IDLE) fail($sformatf("test ends with a shot in state %s", state.name()));
    if (jobs.size() > 0) fail($sformatf("test ends with %0d jobs unfinished", jobs.size()));
    if (expected_records.size() > 0)
      fail($sformatf(
           "%0d expected record beats never arrived, first %s",
           expected_records.size(),
           describe(
               expected_records[0].data
           )
           ));
    if (received_records.size() > 0)
      fail($sformatf(
           "%0d record beats arrived unexpected, first %s",
           received_records.size(),
           describe(
               received_records[0].data
           )
           ));
  endfunction

endmodule
