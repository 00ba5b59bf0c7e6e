// Emitter testbench at reduced queue depths, for late ops, flushes and the holdoff limit.
module tb_emit;
  import jrb_pkg::*;
  import jrb_model_dpi::*;

  // REDUCED DEPTHS
  localparam int unsigned IN_DEPTH = 4;
  localparam int unsigned OPQ_SIZE = 8;
  localparam int unsigned OPQ_START = 4;
  localparam int unsigned ITEM_DEPTH = 2;

  // CALIBRATION, all within the register ranges
  localparam int unsigned DUR_X90 = 4;
  localparam int unsigned DUR_X180 = 8;
  localparam int unsigned DUR_CZ = 6;
  localparam int unsigned REP_DELAY = 16;
  localparam int unsigned WINDOW = 8;  // MEAS handshake to window end, cycles

  localparam int unsigned NCHAN = NQ + NPAIR;  // lane channels, then pair channels
  localparam int unsigned WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic tvalid;
  logic tready;
  logic [AXIS_DW-1:0] tdata;
  logic tuser;
  logic tlast;

  jrb_shot_if shot_bus ();
  jrb_cliff_if cliff_bus ();
  jrb_cliff_if pair_bus ();
  jrb_flush_if flush_bus ();
  jrb_res_if res_bus ();
  jrb_meas_if meas_bus ();
  jrb_state_if state_bus ();
  jrb_status_if status_bus ();

  jrb_emit #(
      .IN_DEPTH  (IN_DEPTH),
      .OPQ_SIZE  (OPQ_SIZE),
      .OPQ_START (OPQ_START),
      .ITEM_DEPTH(ITEM_DEPTH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .shot             (shot_bus.dst),
      .cliff            (cliff_bus.dst),
      .cliff_pair       (pair_bus.dst),
      .flush            (flush_bus.dst),
      .res              (res_bus.emit),
      .meas             (meas_bus.emit),
      .state            (state_bus.dst),
      .status           (status_bus.emit),
      .m_axis_awg_tvalid(tvalid),
      .m_axis_awg_tready(tready),
      .m_axis_awg_tdata (tdata),
      .m_axis_awg_tuser (tuser),
      .m_axis_awg_tlast (tlast)
  );

  always #1.5 clk = ~clk;

  // Inputs are driven and outputs sampled at the falling edge, labelled with the number of
  // rising edges seen so far.
  longint cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(3.0 * WATCHDOG);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $error("watchdog");
    $finish;
  end

  function automatic void fail(input string what);
    errors++;
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
    $error("%s", what);
  endfunction

  // RESERVATION, DEMODULATOR AND DISCRIMINATOR
  // Every reservation is granted, the weights are always ready and no shot has active reset.
  assign res_bus.grant = res_bus.req;
  assign res_bus.release_valid = 1'b0;
  assign res_bus.release_beats = '0;
  assign meas_bus.ready = 1'b1;
  assign state_bus.valid = 1'b0;
  assign state_bus.invalid = 1'b0;
  assign state_bus.tag = '0;
  assign state_bus.state = '0;

  // ABORT AND FLUSH
  // A test requests an abort at a falling edge. The abort is sent in the next cycle and the
  // flush one cycle later unless the emitter is idle, keeping the started shot until its MEAS
  // handshake, as the sequencer does. Its process and the drop counters are declared at the
  // end of the module, after every process that draws random numbers, because each static
  // process is seeded in declaration order and the late-op stimulus must keep its seeds.
  bit abort_request = 1'b0;
  bit kept_valid;
  logic [SHOTID_W-1:0] kept_id;

  // SHOTS
  typedef struct {
    shot_t desc;
    logic [NQ-1:0] lane_en;
    logic [NQ-1:0][QW-1:0] qmap;
  } shot_rec_t;

  // slots of each physical qubit in play order, MEAS last, by shot id
  logic [7:0] want[2**SHOTID_W][NQ][$];
  logic [7:0] want_mask[2**SHOTID_W];  // slot bits the model gives

  shot_rec_t issue_q[$];  // built, descriptor not yet taken
  shot_rec_t start_q[$];  // descriptor taken, first beat not yet seen
  cliff_t feed[NCHAN][$];
  int gap[NCHAN][$];  // cycles to wait before each Clifford
  int credits[NCHAN];
  int wait_left[NCHAN];
  int slow_max = 0;  // largest random gap of the feed
  int awg_ready_pct = 100;
  int shot_count = 0;

  function automatic int duration(input logic [2:0] op);
    if (op == OP_X180) return DUR_X180;
    if (op == OP_CZ) return DUR_CZ;
    return DUR_X90;
  endfunction

  // One shot from the reference model: its descriptor, its Cliffords on the channels and
  // the slots each physical qubit must play.
  function automatic void build_shot(input chandle job, input int mode, input logic [7:0] mask,
                                     input logic [NQ-1:0][QW-1:0] qmap, input int ilv_en,
                                     input int ilv_idx, input int job_id, input int slow);
    shot_rec_t rec;
    int groups;
    int beats;
    logic [SHOTID_W-1:0] id;
    id = SHOTID_W'(shot_count);
    rec.desc = '0;
    rec.desc.tag.shot_id = id;
    rec.desc.tag.job_id = JOBID_W'(job_id);
    rec.desc.tag.mode = mode_e'(mode);
    rec.desc.tag.mask = mask;
    rec.desc.tag.qmap = qmap;
    rec.desc.tag.length = LEN_W'(jrb_shot_length(job));
    rec.desc.ilv_en = ilv_en != 0;
    rec.desc.ilv_idx = CIDX_W'(ilv_idx);
    rec.desc.res_beats = 7'd1;
    rec.qmap = qmap;
    groups = (mode == MODE_RB2) ? NPAIR : NQ;
    for (int l = 0; l < NQ; l++) rec.lane_en[l] = (mode == MODE_RB2) ? mask[l/2] : mask[l];

    beats = jrb_shot_beats(job);
    for (int q = 0; q < NQ; q++) want[id][q].delete();
    want_mask[id] = '1;
    for (int t = 0; t < beats; t++) begin
      logic [63:0] beat;
      beat = 64'(jrb_shot_beat(job, t));
      for (int q = 0; q < NQ; q++) begin
        if (beat[8*q+:3] != 3'(OP_NOP)) want[id][q].push_back(beat[8*q+:8]);
      end
    end

    for (int g = 0; g < groups; g++) begin
      int channel;
      int count;
      if (!mask[g]) continue;
      channel = (mode == MODE_RB2) ? NQ + g : g;
      count   = jrb_shot_ncliff(job, g);
      for (int i = 0; i < count - 1; i += (ilv_en != 0) ? 2 : 1) begin
        cliff_t c;
        c.shot_id = id;
        c.idx = CIDX_W'(jrb_shot_cliff(job, g, i));
        c.ilv = ilv_en != 0;
        c.last = 1'b0;
        feed[channel].push_back(c);
        gap[channel].push_back(slow ? $urandom_range(slow_max) : 0);
      end
      begin
        cliff_t c;
        c.shot_id = id;
        c.idx = CIDX_W'(jrb_shot_recovery(job, g));
        c.ilv = 1'b0;
        c.last = 1'b1;
        feed[channel].push_back(c);
        gap[channel].push_back(slow ? $urandom_range(slow_max) : 0);
      end
    end
    issue_q.push_back(rec);
    shot_count++;
  endfunction

  // FLUSH MODEL
  // The flush drops every shot but the kept one from the issue and start queues and from the
  // Clifford feed, and the kept shot's Cliffords go on at full rate. Cliffords of a dropped
  // shot can still reach the emitter in the flush cycle and after it. A test plans them in
  // stale_plan as a channel and a delay from the flush cycle, and each is put at the front of
  // its channel's feed in its cycle.
  typedef struct {
    int     channel;
    int     delay;
  } stale_plan_t;

  typedef struct {
    int     channel;
    cliff_t item;
    longint at;
  } stale_t;

  stale_plan_t stale_plan[$];
  stale_t stale_q[$];
  int flushes = 0;

  function automatic bit kept(input logic [SHOTID_W-1:0] id);
    return flush_bus.keep_valid && id == flush_bus.keep_id;
  endfunction

  function automatic void apply_flush();
    logic [SHOTID_W-1:0] dropped[$];
    foreach (start_q[i]) dropped.push_back(start_q[i].desc.tag.shot_id);
    foreach (issue_q[i]) dropped.push_back(issue_q[i].desc.tag.shot_id);
    start_q.delete();
    issue_q.delete();
    for (int c = 0; c < NCHAN; c++) begin
      cliff_t kept_feed[$];
      int kept_gap[$];
      for (int i = 0; i < feed[c].size(); i++) begin
        if (kept(feed[c][i].shot_id)) begin
          kept_feed.push_back(feed[c][i]);
          kept_gap.push_back(0);
        end
      end
      feed[c] = kept_feed;
      gap[c] = kept_gap;
      wait_left[c] = 0;
    end

    if (stale_plan.size() != 0 && dropped.size() == 0) fail("the flush dropped no shot");
    foreach (stale_plan[i]) begin
      stale_t entry;
      if (dropped.size() == 0) break;
      entry.channel = stale_plan[i].channel;
      entry.item = '0;
      entry.item.shot_id = dropped[0];
      entry.item.idx = CIDX_W'(5 + 3 * i);
      entry.at = cycle + longint'(stale_plan[i].delay);
      stale_q.push_back(entry);
    end
    stale_plan.delete();
    flushes++;
  endfunction

  function automatic void inject_stale();
    stale_t waiting[$];
    foreach (stale_q[i]) begin
      if (stale_q[i].at <= cycle) begin
        feed[stale_q[i].channel].push_front(stale_q[i].item);
        gap[stale_q[i].channel].push_front(0);
      end else begin
        waiting.push_back(stale_q[i]);
      end
    end
    stale_q = waiting;
  endfunction

  // DRIVERS
  always @(negedge clk) begin
    if (!rst_n) begin
      shot_bus.valid <= 1'b0;
      cliff_bus.valid <= '0;
      pair_bus.valid <= '0;
      tready <= 1'b0;
      for (int c = 0; c < NCHAN; c++) begin
        credits[c]   = IN_DEPTH;
        wait_left[c] = 0;
      end
    end else begin
      if (flush_bus.flush) apply_flush();
      inject_stale();

      // shot descriptors, taken at the next rising edge when ready
      shot_bus.valid = issue_q.size() != 0;
      if (issue_q.size() != 0) shot_bus.shot = issue_q[0].desc;
      if (shot_bus.valid && shot_bus.ready) start_q.push_back(issue_q.pop_front());

      // Cliffords, one a credit
      for (int c = 0; c < NCHAN; c++) begin
        logic send;
        logic credit;
        credit = (c < NQ) ? cliff_bus.credit[c] : pair_bus.credit[c-NQ];
        if (credit) credits[c]++;
        send = 1'b0;
        if (feed[c].size() != 0) begin
          if (wait_left[c] == 0 && gap[c][0] > 0) begin
            wait_left[c] = gap[c][0];
            gap[c][0] = 0;
          end
          if (wait_left[c] > 0) wait_left[c]--;
          else if (credits[c] > 0) send = 1'b1;
        end
        if (c < NQ) begin
          cliff_bus.valid[c] = send;
          if (send) cliff_bus.data[c] = feed[c][0];
        end else begin
          pair_bus.valid[c-NQ] = send;
          if (send) pair_bus.data[c-NQ] = feed[c][0];
        end
        if (send) begin
          credits[c]--;
          void'(feed[c].pop_front());
          void'(gap[c].pop_front());
        end
      end

      tready = $urandom_range(99) < awg_ready_pct;
    end
  end

  // LATE-OP CHECKER
  // A model of the timeline written from the late-op rule. An op reaches the emitter when it
  // is written into its lane's op queue, and can go out from the second cycle after that.
  typedef struct {
    logic [7:0] slot;
    longint written;
  } arrival_t;

  arrival_t arrived[NQ][$];
  shot_rec_t current;
  logic in_shot = 1'b0;
  logic stalled = 1'b0;  // the beat of the previous cycle waits under TREADY low
  int beat_index;
  int free_at[NQ];
  bit starved[NQ];
  logic [7:0] played[NQ][$];
  longint late_want = 0;  // late ops presented so far
  longint late_seen_from = 0;  // cycle from which LATE_OPS must show late_want
  longint late_shown = 0;
  longint late_phase = 0;
  longint starved_beats = 0;
  longint meas_late = 0;
  longint cz_late = 0;
  longint held_starts = 0;
  longint win_end_at = -1;
  longint beats_checked = 0;

  function automatic bit same_slots(input logic [7:0] a[$], input logic [7:0] b[$],
                                    input logic [7:0] mask);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if ((a[i] & mask) !== (b[i] & mask)) return 0;
    return 1;
  endfunction

  function automatic logic [7:0] head(input int l);
    return arrived[l][0].slot;
  endfunction

  function automatic logic [2:0] head_op(input int l);
    logic [7:0] slot;
    slot = arrived[l][0].slot;
    return slot[2:0];
  endfunction

  function automatic bit ready_op(input int l);
    return arrived[l].size() != 0 && arrived[l][0].written <= cycle - 2;
  endfunction

  function automatic void check_beat();
    logic [NQ-1:0][7:0] expected;
    logic [NQ-1:0] issue;
    logic [NQ-1:0] free;
    logic [NQ-1:0] have;
    bit all_done;
    int late_now;

    if (tuser) begin
      if (in_shot) fail("first beat of a shot inside another shot");
      if (start_q.size() == 0) begin
        fail("shot started without a descriptor");
        return;
      end
      current = start_q.pop_front();
      in_shot = 1'b1;
      beat_index = 0;
      for (int l = 0; l < NQ; l++) begin
        free_at[l] = 0;
        starved[l] = 0;
      end
      for (int q = 0; q < NQ; q++) played[q].delete();
    end
    if (!in_shot) begin
      fail("AWG beat outside a shot");
      return;
    end

    all_done = 1;
    for (int l = 0; l < NQ; l++) begin
      free[l] = beat_index >= free_at[l];
      have[l] = ready_op(l);
      if (current.lane_en[l] && !(free[l] && have[l] && head_op(l) == 3'(OP_MEAS))) all_done = 0;
    end
    for (int l = 0; l < NQ; l++) begin
      logic [2:0] op;
      issue[l] = 1'b0;
      if (!current.lane_en[l] || !free[l] || !have[l]) continue;
      op = head_op(l);
      if (all_done) issue[l] = 1'b1;
      else if (op == 3'(OP_CZ))
        issue[l] = current.lane_en[l^1] && free[l^1] && have[l^1] && head_op(l ^ 1) == 3'(OP_CZ);
      else issue[l] = op != 3'(OP_MEAS);
    end

    expected = '0;
    late_now = 0;
    for (int l = 0; l < NQ; l++) begin
      if (current.lane_en[l] && free[l] && !have[l]) begin
        starved[l] = 1;
        starved_beats++;
      end
      if (!issue[l]) continue;
      expected[current.qmap[l]] = head(l);
      if (starved[l]) begin
        late_now++;
        if (all_done) meas_late++;
        if (head_op(l) == 3'(OP_CZ)) cz_late++;
        starved[l] = 0;
      end
      if (!all_done) free_at[l] = beat_index + duration(head_op(l));
      played[current.qmap[l]].push_back(head(l));
      void'(arrived[l].pop_front());
    end

    beats_checked++;
    if (tdata != expected || tuser != (beat_index == 0) || tlast != all_done) begin
      fail($sformatf(
           "shot %0d beat %0d: %016h tuser %0b tlast %0b, the rule gives %016h tlast %0b",
           current.desc.tag.shot_id,
           beat_index,
           tdata,
           tuser,
           tlast,
           expected,
           all_done
           ));
    end
    if (late_now != 0) begin
      late_want += late_now;
      late_phase += late_now;
      late_seen_from = cycle + 1;
    end

    if (all_done) begin
      for (int q = 0; q < NQ; q++) begin
        if (!same_slots(
                played[q], want[current.desc.tag.shot_id][q], want_mask[current.desc.tag.shot_id]
            )) begin
          fail($sformatf(
               "shot %0d qubit %0d played %p, the model %p",
               current.desc.tag.shot_id,
               q,
               played[q],
               want[current.desc.tag.shot_id][q]
               ));
        end
      end
      in_shot = 1'b0;
    end
    beat_index++;
  endfunction

  // A flush keeps the ops of the shot that plays, up to its MEAS, in the queue of each lane
  // the shot uses, and empties every other queue. Nothing is written in the flush cycle, and
  // the beat built in it pops only ops of the kept shot.
  function automatic void flush_arrivals();
    for (int l = 0; l < NQ; l++) begin
      int last;
      if (!u_dut.lane_keep[l]) begin
        arrived[l].delete();
        continue;
      end
      last = arrived[l].size() - 1;
      for (int i = 0; i < arrived[l].size(); i++) begin
        if (arrived[l][i].slot[2:0] == 3'(OP_MEAS)) begin
          last = i;
          break;
        end
      end
      while (arrived[l].size() > last + 1) void'(arrived[l].pop_back());
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      // op queue writes of this cycle
      for (int l = 0; l < NQ; l++) begin
        if (u_dut.opq_wr_valid[l]) begin
          for (int k = 0; k < int'(u_dut.opq_wr_count[l]); k++) begin
            arrived[l].push_back('{u_dut.opq_wr_data[l][k], cycle});
          end
        end
      end

      // a shot that starts on the pair rule with a lane short of its start level
      if (u_dut.start_allowed
          && ((u_dut.pair_held & ~u_dut.opq_start_ok & u_dut.desc[u_dut.head_slot].lane_en) != '0))
        held_starts++;

      // LATE_OPS follows the presented late ops one cycle later
      if (cycle >= late_seen_from) late_shown = late_want;
      // After a mismatch the rule's count restarts from the counter, to report each step once.
      if (status_bus.late_ops != 32'(late_shown)) begin
        fail($sformatf("LATE_OPS %0d, the rule gives %0d", status_bus.late_ops, late_shown));
        late_want  = late_want - late_shown + longint'(status_bus.late_ops);
        late_shown = status_bus.late_ops;
      end

      if (tvalid && !stalled) check_beat();
      if (!tvalid && in_shot) fail("TVALID low inside a shot");
      if (flush_bus.flush) flush_arrivals();
    end
  end

  // Handshakes are taken at the rising edge, after TREADY has been driven.
  always @(posedge clk) begin
    stalled <= tvalid && !tready;
    if (meas_bus.meas) win_end_at <= cycle + WINDOW;
    else if (flush_bus.abort && win_end_at > cycle) win_end_at <= cycle + 1;
  end

  // window end a fixed time after the MEAS handshake
  always @(negedge clk) begin
    if (!rst_n) meas_bus.win_end <= 1'b0;
    else meas_bus.win_end <= cycle == win_end_at;
  end

  // STIMULUS
  function automatic logic [NQ-1:0][QW-1:0] random_qmap();
    int order[NQ];
    logic [NQ-1:0][QW-1:0] qmap;
    foreach (order[q]) order[q] = q;
    order.shuffle();
    foreach (order[q]) qmap[q] = QW'(order[q]);
    return qmap;
  endfunction

  // first two-qubit index whose gate has ops on the first qubit only
  function automatic int one_sided_gate();
    for (int index = 0; index < NC2; index++) begin
      int first;
      first = jrb_c2_dec(index, 0);
      if (first >= 0 && (first & 15) >= 3 && jrb_c2_dec(index, 1) == 0) return index;
    end
    return -1;
  endfunction

  task automatic wait_drained(input int limit);
    /*verilator no_inline_task*/
    longint start;
    start = cycle;
    while (issue_q.size() != 0 || start_q.size() != 0 || in_shot || !shot_bus.idle) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail("shots did not drain");
        return;
      end
    end
  endtask

  // Each job plays shots of one mode. A shot is fed in one of three ways: at full rate, with
  // random gaps on every channel, or with one slow channel.
  task automatic run_job(input int mode, input int shots, input int ilv_idx, input int seed);
    /*verilator no_inline_task*/
    chandle job;
    logic [7:0] mask;
    logic [NQ-1:0][QW-1:0] qmap;
    int length;
    int ilv_en;
    late_phase = 0;
    ilv_en = ilv_idx >= 0;
    for (int s = 0; s < shots; s++) begin
      int unsigned packed_qmap;
      int feed_kind;
      mask = (mode == MODE_RB2) ? 8'($urandom_range(15, 1)) : 8'($urandom_range(255, 1));
      if (s < 2) mask = (mode == MODE_RB2) ? 8'h0F : 8'hFF;
      qmap = random_qmap();
      packed_qmap = 0;
      for (int q = 0; q < NQ; q++) packed_qmap |= int'(qmap[q]) << (3 * q);
      length = (mode == MODE_RB2) ? $urandom_range(24, 3) : $urandom_range(40, 6);
      job = jrb_job_new(
          mode,
          int'(mask),
          packed_qmap,
          ilv_en,
          ilv_en ? ilv_idx : 0,
          0,
          10 + mode,
          1,
          1,
          1,
          seed + s,
          32'h5A5A_0000 + s
      );
      jrb_job_set_len(job, 0, length);
      jrb_job_set_dur(job, DUR_X90, DUR_X180, DUR_CZ);
      if (!jrb_job_next_shot(job)) fail("model gave no shot");
      feed_kind = s % 3;
      slow_max = (mode == MODE_RB2) ? 160 : (ilv_en ? 30 : 16);
      awg_ready_pct = (s % 4 == 3) ? 60 : 100;
      build_shot(job, mode, mask, qmap, ilv_en, ilv_idx, 10 + mode, feed_kind != 0);
      if (feed_kind == 2) begin
        // only the channel of the first enabled group stays slow
        int slow_channel;
        slow_channel = -1;
        for (int g = NQ - 1; g >= 0; g--) begin
          if (mask[g]) slow_channel = (mode == MODE_RB2) ? NQ + g : g;
        end
        for (int c = 0; c < NCHAN; c++) begin
          for (int i = 0; i < gap[c].size(); i++) begin
            if (c != slow_channel) gap[c][i] = 0;
          end
        end
      end
      jrb_job_free(job);

      // the next shot is built once this one's descriptor is taken
      while (issue_q.size() != 0) @(negedge clk);
    end
    wait_drained(200000);
  endtask

  // op list of one qubit from jrb_c2_dec holds a CZ
  function automatic bit has_cz(input int packed_ops);
    for (int i = 0; i < (packed_ops & 15); i++) begin
      if (((packed_ops >> (4 + 3 * i)) & 7) == int'(OP_CZ)) return 1;
    end
    return 0;
  endfunction

  // A pair shot from chosen Cliffords, every one with the interleaved gate. Only op codes
  // and partners are expected, from the model's decomposition of each Clifford.
  function automatic void build_pair_shot(input logic [NQ-1:0][QW-1:0] qmap, input int gate,
                                          input int cliffs[$]);
    shot_rec_t rec;
    logic [SHOTID_W-1:0] id;
    int items[$];
    int product;
    id = SHOTID_W'(shot_count);
    rec.desc = '0;
    rec.desc.tag.shot_id = id;
    rec.desc.tag.job_id = JOBID_W'(14);
    rec.desc.tag.mode = MODE_RB2;
    rec.desc.tag.mask = 8'h01;
    rec.desc.tag.qmap = qmap;
    rec.desc.tag.length = LEN_W'(cliffs.size());
    rec.desc.ilv_en = 1'b1;
    rec.desc.ilv_idx = CIDX_W'(gate);
    rec.desc.res_beats = 7'd1;
    rec.qmap = qmap;
    rec.lane_en = 8'h03;

    product = 0;
    foreach (cliffs[i]) begin
      cliff_t c;
      c.shot_id = id;
      c.idx = CIDX_W'(cliffs[i]);
      c.ilv = 1'b1;
      c.last = 1'b0;
      feed[NQ].push_back(c);
      gap[NQ].push_back(0);
      items.push_back(cliffs[i]);
      items.push_back(gate);
      product = jrb_c2_mul(jrb_c2_mul(gate, cliffs[i]), product);
    end
    begin
      cliff_t c;
      c.shot_id = id;
      c.idx = CIDX_W'(jrb_c2_inv(product));
      c.ilv = 1'b0;
      c.last = 1'b1;
      feed[NQ].push_back(c);
      gap[NQ].push_back(0);
      items.push_back(jrb_c2_inv(product));
    end

    for (int q = 0; q < NQ; q++) want[id][q].delete();
    want_mask[id] = 8'hE7;
    for (int k = 0; k < 2; k++) begin
      logic [QW-1:0] self;
      logic [QW-1:0] other;
      self  = qmap[k];
      other = qmap[1-k];
      foreach (items[i]) begin
        int ops;
        ops = jrb_c2_dec(items[i], k);
        for (int j = 0; j < (ops & 15); j++) begin
          logic [2:0] op;
          op = 3'((ops >> (4 + 3 * j)) & 7);
          want[id][self].push_back({(op == 3'(OP_CZ)) ? other : 3'd0, 2'd0, op});
        end
      end
      want[id][self].push_back({3'd0, 2'd0, 3'(OP_MEAS)});
    end
    issue_q.push_back(rec);
    shot_count++;
  endfunction

  // Fills at full rate with a gate that plays on the first qubit only, and random Cliffords
  // with at most one op and no CZ on the second qubit. The first qubit's items fill their FIFO
  // before the second qubit has its start level, so the shot starts on the pair rule, and
  // the second qubit then runs dry while its partner plays the gates.
  task automatic run_held(input int shots, input int gate);
    /*verilator no_inline_task*/
    int pool[$];
    late_phase = 0;
    slow_max = 0;
    awg_ready_pct = 100;
    for (int index = 0; index < NC2; index++) begin
      int second;
      second = jrb_c2_dec(index, 1);
      if (second >= 0 && (second & 15) <= 1 && !has_cz(second) && !has_cz(jrb_c2_dec(index, 0)))
        pool.push_back(index);
    end
    for (int s = 0; s < shots; s++) begin
      int cliffs[$];
      repeat ($urandom_range(12, 6)) cliffs.push_back(pool[$urandom_range(pool.size()-1)]);
      build_pair_shot(random_qmap(), gate, cliffs);
      while (issue_q.size() != 0) @(negedge clk);
    end
    wait_drained(200000);
    $display("%0d Cliffords with at most one op and no CZ on the second qubit", pool.size());
  endtask

  // LATE OPS
  task automatic run_late_op();
    /*verilator no_inline_task*/
    int gate;

    // RB1, without and with an interleaved X90
    run_job(MODE_RB1, 24, -1, 100);
    $display("RB1: %0d late ops", late_phase);
    if (late_phase == 0) fail("no late op in RB1");
    run_job(MODE_RB1, 12, 16, 200);
    $display("RB1 interleaved: %0d late ops", late_phase);

    // RB2, without and with a gate that plays on the first qubit only
    run_job(MODE_RB2, 18, -1, 300);
    $display("RB2: %0d late ops", late_phase);
    if (late_phase == 0) fail("no late op in RB2");
    gate = one_sided_gate();
    if (gate < 0) fail("no one-sided two-qubit gate");
    run_job(MODE_RB2, 12, gate, 400);
    $display("RB2 interleaved C(%0d): %0d late ops", gate, late_phase);
    held_starts = 0;
    run_held(16, gate);
    $display("RB2 pair rule: %0d late ops, %0d starts on the pair rule", late_phase, held_starts);
    if (held_starts == 0) fail("no shot started on the pair rule");
    if (late_phase == 0) fail("no late op after starts on the pair rule");
    $display("%0d shots started on the pair rule with a lane below its start level", held_starts);
  endtask

  // FLUSH WITH CLIFFORDS OF DROPPED SHOTS
  // Cliffords of flushed shots arrive in the flush cycle and after it, ahead of the kept
  // shot's remaining Cliffords or of the next shot's. They are dropped without an op and
  // return their credits, the kept shot plays as the model gives, and the shots after the
  // flush play from clean queues.
  int lane_drops = 0;  // Clifford of another shot dropped at the head of a lane's buffer
  int pair_drops = 0;
  int flush_drops = 0;  // Clifford of another shot arriving in the flush cycle
  int flush_takes = 0;  // Clifford of the kept shot arriving in the flush cycle

  // One shot of every group from the model, fed at full rate. Its Clifford number hold_index
  // on the channels in hold_channels waits until a flush.
  localparam int HOLD_CYCLES = 1_000_000;

  function automatic void flush_shot(input int mode, input int length, input int seed,
                                     input int hold_index, input int hold_channels[$]);
    chandle job;
    int queued[NCHAN];
    int unsigned packed_qmap;
    logic [NQ-1:0][QW-1:0] qmap;
    logic [7:0] mask;
    mask = (mode == MODE_RB2) ? 8'h0F : 8'hFF;
    qmap = random_qmap();
    packed_qmap = 0;
    for (int q = 0; q < NQ; q++) packed_qmap |= int'(qmap[q]) << (3 * q);
    job = jrb_job_new(mode, int'(mask), packed_qmap, 0, 0, 0, 20 + mode, 1, 1, 1, seed,
                      32'h3C3C_0000 + seed);
    jrb_job_set_len(job, 0, length);
    jrb_job_set_dur(job, DUR_X90, DUR_X180, DUR_CZ);
    if (!jrb_job_next_shot(job)) fail("model gave no shot");
    for (int c = 0; c < NCHAN; c++) queued[c] = feed[c].size();
    build_shot(job, mode, mask, qmap, 0, 0, 20 + mode, 0);
    jrb_job_free(job);
    foreach (hold_channels[i]) begin
      int c = hold_channels[i];
      if (feed[c].size() > queued[c] + hold_index) gap[c][queued[c]+hold_index] = HOLD_CYCLES;
      else fail($sformatf("shot too short to hold Clifford %0d on channel %0d", hold_index, c));
    end
  endfunction

  typedef enum int {
    ABORT_PLAYING,
    ABORT_READOUT,
    ABORT_WAITING
  } abort_point_e;

  // A round plays a long shot, with a shorter one behind it and a third in the issue queue.
  // The abort comes while the first shot plays, in its readout, or while it waits to start
  // with its first Cliffords held. In a playing shot, Clifford 10 of the first two channels is
  // held, so that both channels have credits in the flush cycle: the first then sends the
  // kept shot's held Clifford and the second a Clifford of a dropped shot, ahead of its own
  // held one. The other channels of the mode get a Clifford of a dropped shot three cycles
  // after the flush, and in the other rounds the channels alternate between the two.
  task automatic flush_round(input int mode, input abort_point_e point, input int seed);
    /*verilator no_inline_task*/
    logic [SHOTID_W-1:0] first;
    int groups;
    int base;
    int held[$];
    int count;
    longint since;
    groups = (mode == MODE_RB2) ? NPAIR : NQ;
    base = (mode == MODE_RB2) ? NQ : 0;
    first = SHOTID_W'(shot_count);
    count = flushes;
    held.delete();
    if (point == ABORT_PLAYING) held = '{base, base + 1};
    if (point == ABORT_WAITING) for (int g = 0; g < groups; g++) held.push_back(base + g);

    flush_shot(mode, (mode == MODE_RB2) ? 16 : 40, seed, point == ABORT_WAITING ? 0 : 10, held);
    held.delete();
    flush_shot(mode, (mode == MODE_RB2) ? 8 : 20, seed + 1, 0, held);
    flush_shot(mode, 6, seed + 2, 0, held);
    for (int g = 0; g < groups; g++) begin
      stale_plan_t entry;
      entry.channel = base + g;
      if (point == ABORT_PLAYING) entry.delay = (g == 1) ? 0 : 3;
      else entry.delay = (g % 2 == 0) ? 0 : 3;
      if (!(point == ABORT_PLAYING && g == 0)) stale_plan.push_back(entry);
    end

    since = cycle;
    case (point)
      ABORT_PLAYING: begin
        while (!(in_shot && current.desc.tag.shot_id == first && beat_index >= 6))
          @(negedge clk);
      end
      ABORT_READOUT: begin
        while (!(meas_bus.meas && meas_bus.tag.shot_id == first)) @(negedge clk);
        repeat (2) @(negedge clk);
      end
      default: begin
        while (!(start_q.size() == 2 && cycle - since >= 30)) @(negedge clk);
      end
    endcase
    abort_request = 1'b1;
    while (flushes == count && cycle < since + 100000) @(negedge clk);
    if (flushes == count) fail("no flush after the abort");

    // two shots after the flush
    held.delete();
    flush_shot(mode, 12, seed + 3, 0, held);
    flush_shot(mode, 10, seed + 4, 0, held);
    wait_drained(200000);
  endtask

  task automatic run_flush();
    /*verilator no_inline_task*/
    for (int pass = 0; pass < 2; pass++) begin
      for (int point = 0; point < 3; point++) begin
        flush_round(MODE_RB1, abort_point_e'(point), 500 + 20 * (2 * point + pass));
        flush_round(MODE_RB2, abort_point_e'(point), 510 + 20 * (2 * point + pass));
      end
    end
    repeat (20) @(negedge clk);
    $display("%0d flushes, Cliffords of dropped shots: %0d dropped at a lane's head, %0d at a %s",
             flushes, lane_drops, pair_drops, $sformatf(
             "pair's head, %0d in the flush cycle (%0d of the kept shot taken)", flush_drops,
             flush_takes));
    if (lane_drops == 0 || pair_drops == 0)
      fail("no Clifford of a dropped shot reached a buffer head");
    if (flush_drops == 0 || flush_takes == 0)
      fail("no Clifford of the kept shot and of a dropped one arrived in a flush cycle");
    for (int c = 0; c < NCHAN; c++)
      if (credits[c] != IN_DEPTH)
        fail($sformatf("channel %0d holds %0d credits at the end, expected %0d", c, credits[c],
                       IN_DEPTH));
  endtask

  // HOLDOFF AFTER 2^32 IDLE CYCLES
  // With REP_DELAY at its largest, a shot may start only once the holdoff count saturates.
  // The count is set 40 cycles short of saturation, which stands for an engine idle since an
  // end event 2^32 - 44 cycles earlier, because the count runs three ahead of the cycles
  // since the event. The fully queued shot must then start exactly when the delay has
  // elapsed, and the count must stay saturated while the shot plays.
  localparam int unsigned SATURATE_SHORT = 40;

  task automatic run_holdoff_saturation();
    /*verilator no_inline_task*/
    longint deposit;
    longint first_beat;
    int beats;
    int none[$];
    cfg.rep_delay = '1;
    flush_shot(MODE_RB1, 12, 900, 0, none);
    repeat (300) @(negedge clk);
    if (start_q.size() != 1 || tvalid) fail("the shot was not waiting for the holdoff");

    deposit = cycle;
    force u_dut.u_holdoff.count = '1 - REP_W'(SATURATE_SHORT);
    @(negedge clk);
    release u_dut.u_holdoff.count;
    while (!(tvalid && tuser) && cycle < deposit + 1000) @(negedge clk);
    first_beat = cycle;
    $display("first beat %0d cycles after the holdoff count was set", first_beat - deposit);
    if (first_beat != deposit + 4 + SATURATE_SHORT)
      fail($sformatf("first beat %0d cycles after the count was set, expected %0d",
                     first_beat - deposit, 4 + SATURATE_SHORT));

    beats = 0;
    do begin
      if (u_dut.u_holdoff.count != '1 || !u_dut.u_holdoff.elapsed)
        fail($sformatf("holdoff count 0x%0h, elapsed %0b while the shot plays",
                       u_dut.u_holdoff.count, u_dut.u_holdoff.elapsed));
      beats++;
      @(negedge clk);
    end while (!(tvalid && tlast) && beats < 1000);
    $display("holdoff count saturated through %0d cycles of the shot", beats);
    wait_drained(20000);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "late_op";
    cfg = '0;
    cfg.dur_x90 = DUR_W'(DUR_X90);
    cfg.dur_x180 = DUR_W'(DUR_X180);
    cfg.dur_cz = DUR_W'(DUR_CZ);
    cfg.rep_delay = REP_W'(REP_DELAY);
    cfg.settle = SETTLE_W'(REP_DELAY);
    shot_bus.valid = 1'b0;
    shot_bus.shot = '0;
    cliff_bus.valid = '0;
    cliff_bus.data = '0;
    pair_bus.valid = '0;
    pair_bus.data = '0;
    tready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "late_op": run_late_op();
      "flush": run_flush();
      "holdoff_saturation": run_holdoff_saturation();
      default: fail({"unknown test ", test});
    endcase

    repeat (4) @(negedge clk);
    $display(
        "%0d shots, %0d beats checked, %0d late ops (%0d MEAS, %0d CZ), %0d starved lane beats",
        shot_count, beats_checked, late_want, meas_late, cz_late, starved_beats);
    if (status_bus.late_ops != 32'(late_want)) fail("LATE_OPS differs at the end");
    if (beats_checked == 0) fail("no beat checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // SEQUENCER SIDE OF THE ABORT
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_bus.abort <= 1'b0;
      flush_bus.flush <= 1'b0;
      flush_bus.keep_valid <= 1'b0;
      flush_bus.keep_id <= '0;
      kept_valid <= 1'b0;
      kept_id <= '0;
    end else begin
      flush_bus.abort <= abort_request;
      abort_request = 1'b0;
      flush_bus.flush <= flush_bus.abort && !shot_bus.idle;
      flush_bus.keep_valid <= kept_valid;
      flush_bus.keep_id <= kept_id;
      if (shot_bus.started) begin
        kept_valid <= 1'b1;
        kept_id <= shot_bus.started_id;
      end else if (meas_bus.meas) begin
        kept_valid <= 1'b0;
      end
    end
  end

  // DROPPED CLIFFORDS
  for (genvar l = 0; l < NQ; l++) begin : g_lane_drop
    always @(posedge clk) begin
      if (rst_n && u_dut.g_lane[l].u_expand.drop_head) lane_drops++;
      if (rst_n && flush_bus.flush && cliff_bus.valid[l]) begin
        if (u_dut.g_lane[l].u_expand.u_inbuf.keep_incoming) flush_takes++;
        else flush_drops++;
      end
    end
  end

  for (genvar p = 0; p < NPAIR; p++) begin : g_pair_drop
    always @(posedge clk) begin
      if (rst_n && u_dut.g_pair[p].g_used.u_pair.drop_head) pair_drops++;
      if (rst_n && flush_bus.flush && pair_bus.valid[p]) begin
        if (u_dut.g_pair[p].g_used.u_pair.u_inbuf.keep_incoming) flush_takes++;
        else flush_drops++;
      end
    end
  end

endmodule
