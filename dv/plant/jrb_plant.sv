module jrb_plant
  import jrb_model_dpi::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    input  logic          awg_tvalid,
    input  logic          awg_tready,
    input  logic   [63:0] awg_tdata,
    input  logic          awg_tuser,
    input  logic          awg_tlast,
    input  logic          axil_awvalid,
    input  logic          axil_awready,
    input  logic   [15:0] axil_awaddr,
    input  logic          axil_wvalid,
    input  logic          axil_wready,
    input  logic   [31:0] axil_wdata,
    input  logic   [ 3:0] axil_wstrb,
    input  logic          axil_bvalid,
    input  logic          axil_bready,
    input  logic   [ 1:0] axil_bresp,
    output logic          adc_valid,
    output logic   [71:0] adc_data,
    output logic          ro_done,
    output logic          ro_invalid,
    output logic   [ 7:0] ro_states,
    output logic   [ 7:0] ro_mask,
    output longint        ro_meas_cycle,
    output longint        ro_last_cycle
);

  import "DPI-C" function int jrb_plant_selftest();
  import "DPI-C" function void jrb_plant_init(
    input int  seed,
    input real rate,
    input real amplitude,
    input real sigma
  );
  import "DPI-C" function void jrb_plant_set_rate(input real rate);
  import "DPI-C" function void jrb_plant_set_tone(
    input int q,
    input int unsigned ftw,
    input int unsigned phase
  );
  import "DPI-C" function void jrb_plant_ground();
  import "DPI-C" function int jrb_plant_beat(
    input int unsigned lo,
    input int unsigned hi
  );
  import "DPI-C" function int jrb_plant_sample(
    input int n,
    input int k
  );
  import "DPI-C" function void jrb_plant_calibrate(
    input  int q,
    input  int beats,
    output int coef,
    output int thresh
  );
  import "DPI-C" function real jrb_plant_margin(
    input int q,
    input int beats
  );
  import "DPI-C" function longint jrb_plant_gates();
  import "DPI-C" function longint jrb_plant_errors();
  import "DPI-C" function void jrb_plant_extra1(
    input int  q,
    input real rate
  );
  import "DPI-C" function void jrb_plant_extra2(
    input int  a,
    input int  b,
    input real rate
  );
  import "DPI-C" function longint jrb_plant_extra_errors();

  // SETTINGS
  int unsigned ro_delay = 64;
  int unsigned ro_beats = 600;
  longint relax_cycles = 1000;  // idle time that returns every qubit to ground
  bit adc_stopped;  // held low from the stop point on
  int stop_window = -1;  // window number that stops, -1 for none
  int stop_beat;
  int resume_after = 1;  // restart the ADC after the stopped window
  int idle_gap_percent = 10;
  int gap_window = -1;  // window number with one missing beat
  int gap_beat;
  int gap_percent;  // chance of one missing beat at a random place in a window
  bit fixed_samples;  // every lane of every window beat at fixed_value
  int fixed_value;

  // EXTRA ERROR ON THE INTERLEAVED GATE
  // The plant walks its own copy of the job and marks, per physical qubit, the op ordinals of
  // the shot that belong to the interleaved gate.
  real extra_rate;  // 0 turns the extra error off
  chandle extra_job;
  int extra_mode;
  int extra_mask;
  int unsigned extra_qmap;
  int extra_ops[8][$];  // marked op ordinals of the shot, in order
  int extra_partner[8];  // the pair's other qubit, or -1 for a single-qubit error
  int op_count[8];
  int extra_marked;  // marked ops played

  // WINDOW STATE
  bit win_open;
  longint win_first;
  longint win_last;
  bit win_invalid;
  logic [7:0] win_states;
  logic [7:0] win_mask;
  longint win_meas;
  int window_count;
  longint last_end;
  int errors;
  int random_gap_beat;
  int missing_beats;  // adc_valid low inside windows
  int invalid_readouts;
  int misread_readouts;  // valid readouts whose discriminated state differs from the qubit's
  int unweighted_readouts;  // valid readouts decided without known weights
  logic [7:0] win_true_states;
  int cz_count[8][8];  // CZs applied, by the lower and the higher qubit
  bit meas_early;  // MEAS beat already applied while presented, RO_DELAY 0 only
  int meas_early_result;

  // REGISTERS SEEN ON THE HOST PORT
  // Writes are taken from the port in the cycle their B response is first presented, which is
  // the cycle they take effect. An ABORT must close the window in that very cycle.
  logic [15:0] snoop_addr;
  logic [31:0] snoop_data;
  logic [3:0] snoop_strb;
  bit b_presented;
  bit abort_now;
  longint abort_seen_cycle;
  int unsigned reg_ftw[8];
  int unsigned reg_phase[8];
  int unsigned reg_coef[8];
  int unsigned reg_thresh[8];
  logic [31:0] reg_weight[8][1024];
  bit weight_known[8][1024];

  // CAPTURE OF THE LAST WINDOW
  logic [71:0] capture_data[1024];
  bit capture_valid[1024];
  int capture_beats;
  int capture_window;

  initial begin
    adc_valid = 0;
    adc_data = '0;
    ro_done = 0;
    ro_invalid = 0;
    ro_states = '0;
    ro_mask = '0;
    ro_meas_cycle = 0;
    ro_last_cycle = 0;
    win_open = 0;
    window_count = 0;
    last_end = -1000000;
    errors = 0;
    adc_stopped = 0;
    fixed_samples = 0;
    fixed_value = 0;
    random_gap_beat = -1;
    missing_beats = 0;
    invalid_readouts = 0;
    misread_readouts = 0;
    unweighted_readouts = 0;
    meas_early = 0;
    b_presented = 0;
    abort_now = 0;
    abort_seen_cycle = -1;
    register_defaults();
    foreach (weight_known[q, n]) weight_known[q][n] = 0;
    foreach (cz_count[a, b]) cz_count[a][b] = 0;
    capture_beats = 0;
    capture_window = -1;
    extra_rate = 0.0;
    extra_job = null;
    extra_marked = 0;
    if (!jrb_plant_selftest()) begin
      $error("plant: tableau self-test failed");
      errors++;
    end
  end

  // SETUP
  task automatic configure(input int seed, input real rate, input real amplitude, input real sigma);
    jrb_plant_init(seed, rate, amplitude, sigma);
  endtask

  task automatic set_readout(input int unsigned delay, input int unsigned beats,
                             input longint relax);
    ro_delay = delay;
    ro_beats = beats;
    relax_cycles = relax;
  endtask

  function automatic void set_tone(input int q, input int unsigned ftw, input int unsigned phase);
    jrb_plant_set_tone(q, ftw, phase);
  endfunction

  function automatic void calibrate(input int q, output int coef, output int thresh);
    jrb_plant_calibrate(q, int'(ro_beats), coef, thresh);
  endfunction

  function automatic real margin(input int q);
    return jrb_plant_margin(q, int'(ro_beats));
  endfunction

  function automatic longint gates();
    return jrb_plant_gates();
  endfunction

  function automatic longint injected();
    return jrb_plant_errors();
  endfunction

  function automatic void set_rate(input real rate);
    jrb_plant_set_rate(rate);
  endfunction

  // The job must be a fresh model copy of the next job to run, which the plant then owns.
  function automatic void set_extra(input chandle job, input int mode, input int mask,
                                    input int unsigned qmap, input real rate);
    if (extra_job != null) jrb_job_free(extra_job);
    extra_job  = job;
    extra_mode = mode;
    extra_mask = mask;
    extra_qmap = qmap;
    extra_rate = rate;
  endfunction

  function automatic longint extra_injected();
    return jrb_plant_extra_errors();
  endfunction

  function automatic void discard();
    win_open   = 0;
    meas_early = 0;
    foreach (extra_ops[q]) extra_ops[q].delete();
    jrb_plant_ground();
  endfunction

  // HOST PORT SNOOP
  function automatic void register_defaults();
    ro_delay = 64;
    ro_beats = 600;
    for (int q = 0; q < 8; q++) begin
      reg_ftw[q] = 0;
      reg_phase[q] = 0;
      reg_coef[q] = 0;
      reg_thresh[q] = 0;
    end
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function automatic void apply_write(input logic [15:0] addr, input logic [31:0] data,
                                      input logic [3:0] strb);
    logic [15:0] word;
    int q;
    int n;
    word = {addr[15:2], 2'b00};
    q = int'(word[4:2]);
    if (word[15]) begin
      q = int'(word[14:12]);
      n = int'(word[11:2]);
      reg_weight[q][n] = merge(reg_weight[q][n], data, strb);
      weight_known[q][n] = weight_known[q][n] || strb == 4'hF;
    end else if (word == 16'h008) begin
      if (strb[0] && data[1]) abort_now = 1;
    end else if (word == 16'h10C) ro_delay = merge(ro_delay, data, strb) & 32'hFFFF;
    else if (word == 16'h110) ro_beats = merge(ro_beats, data, strb) & 32'h7FF;
    else if (word >= 16'h120 && word < 16'h140) reg_ftw[q] = merge(reg_ftw[q], data, strb);
    else if (word >= 16'h140 && word < 16'h160) reg_phase[q] = merge(reg_phase[q], data, strb);
    else if (word >= 16'h160 && word < 16'h180) reg_coef[q] = merge(reg_coef[q], data, strb);
    else if (word >= 16'h180 && word < 16'h1A0) reg_thresh[q] = merge(reg_thresh[q], data, strb);
  endfunction

  function automatic void snoop();
    abort_now = 0;
    if (axil_awvalid && axil_awready) snoop_addr = axil_awaddr;
    if (axil_wvalid && axil_wready) begin
      snoop_data = axil_wdata;
      snoop_strb = axil_wstrb;
    end
    if (axil_bvalid && !b_presented) begin
      b_presented = 1;
      if (axil_bresp == 2'b00) apply_write(snoop_addr, snoop_data, snoop_strb);
      if (abort_now) abort_seen_cycle = cycle;
    end
    if (axil_bvalid && axil_bready) b_presented = 0;
  endfunction

  // READOUT DECISION
  // Integrates the captured window with the weights and tone settings written to the design and
  // discriminates it as the model does, so short or crowded windows are predicted as read.
  function automatic logic [7:0] decide(input logic [7:0] measured, input logic [7:0] actual);
    logic [7:0] states;
    chandle dm;
    logic [71:0] beat;
    logic signed [15:0] wi;
    logic signed [15:0] wq;
    longint i_value;
    longint q_value;
    bit known;
    states = actual;
    for (int q = 0; q < 8; q++) begin
      if (!measured[q]) continue;
      known = 1;
      for (int n = 0; n < capture_beats; n++) known &= weight_known[q][n];
      if (!known) begin
        unweighted_readouts++;
        continue;
      end
      dm = jrb_dm_new(reg_ftw[q], reg_phase[q]);
      for (int n = 0; n < capture_beats; n++) begin
        beat = capture_data[n];
        wi   = reg_weight[q][n][15:0];
        wq   = reg_weight[q][n][31:16];
        jrb_dm_beat(dm, int'(capture_valid[n]), sample_of(beat, 0), sample_of(beat, 1), sample_of(
                    beat, 2), sample_of(beat, 3), sample_of(beat, 4), sample_of(beat, 5), int'(wi),
                    int'(wq));
      end
      i_value = longint'($floor(jrb_dm_i(dm) + 0.5));
      q_value = longint'($floor(jrb_dm_q(dm) + 0.5));
      jrb_dm_free(dm);
      states[q] = 1'(jrb_disc(i_value, q_value, int'(reg_coef[q][15:0]), int'(reg_coef[q][31:16]),
                              int'(reg_thresh[q])));
    end
    return states;
  endfunction

  function automatic int sample_of(input logic [71:0] beat, input int k);
    logic signed [11:0] x;
    x = beat[12*k+:12];
    return int'(x);
  endfunction

  // AWG BEATS AND READOUT WINDOWS
  function automatic bit holds_meas(input logic [63:0] data);
    for (int q = 0; q < 8; q++) if (data[8*q+:3] == 3'd5) return 1;
    return 0;
  endfunction

  // EXTRA ERROR MARKS
  function automatic int ops_of(input int idx, input int qubit);
    int decomposition;
    if (extra_mode == 0) begin
      decomposition = jrb_c1_dec(idx);
      return qubit == 0 ? decomposition[13:12] : 0;
    end
    decomposition = jrb_c2_dec(idx, qubit);
    return decomposition[3:0];
  endfunction

  // Every second Clifford of an interleaved shot is the gate. Its first op on the first qubit
  // that has one is marked, which is enough because a depolarizing error commutes with every
  // gate on its qubits.
  function automatic void plan_extra();
    foreach (op_count[q]) begin
      if (extra_ops[q].size() != 0) begin
        $error("plant: %0d marked ops of qubit %0d not played in the last shot",
               extra_ops[q].size(), q);
        errors++;
      end
      op_count[q] = 0;
      extra_ops[q].delete();
      extra_partner[q] = -1;
    end
    if (extra_job == null || extra_rate <= 0.0) return;
    if (!jrb_job_next_shot(extra_job)) begin
      $error("plant: shot started after the marked job's last shot");
      errors++;
      return;
    end
    for (int g = 0; g < (extra_mode == 1 ? 4 : 8); g++) begin
      int qubit  [2];
      int count  [2];
      int ncliff;
      if (!extra_mask[g]) continue;
      qubit[0] = extra_mode == 1 ? (extra_qmap >> (6 * g)) & 7 : (extra_qmap >> (3 * g)) & 7;
      qubit[1] = extra_mode == 1 ? (extra_qmap >> (6 * g + 3)) & 7 : -1;
      count = '{0, 0};
      ncliff = jrb_shot_ncliff(extra_job, g);
      for (int i = 0; i < ncliff; i++) begin
        int idx = jrb_shot_cliff(extra_job, g, i);
        int ops[2];
        ops[0] = ops_of(idx, 0);
        ops[1] = extra_mode == 1 ? ops_of(idx, 1) : 0;
        if (i % 2 == 1 && i < ncliff - 1) begin
          int side = ops[0] > 0 ? 0 : ops[1] > 0 ? 1 : -1;
          if (side < 0) begin
            $error("plant: the interleaved gate C(%0d) has no op to mark", idx);
            errors++;
          end else begin
            extra_ops[qubit[side]].push_back(count[side]);
            extra_partner[qubit[side]] = qubit[1-side];
          end
        end
        count[0] += ops[0];
        count[1] += ops[1];
      end
    end
  endfunction

  function automatic void extra_step(input logic [63:0] data);
    for (int q = 0; q < 8; q++) begin
      int op = int'(data[8*q+:3]);
      if (op < 1 || op > 4) continue;
      if (extra_ops[q].size() != 0 && extra_ops[q][0] == op_count[q]) begin
        void'(extra_ops[q].pop_front());
        extra_marked++;
        if (extra_partner[q] < 0) jrb_plant_extra1(q, extra_rate);
        else jrb_plant_extra2(q, extra_partner[q], extra_rate);
      end
      op_count[q]++;
    end
  endfunction


  // A CZ is one gate of two slots, each of which must name the other.
  function automatic void check_cz(input logic [63:0] data);
    for (int q = 0; q < 8; q++) begin
      int partner;
      if (data[8*q+:3] != 3'd4) continue;
      partner = int'(data[8*q+5+:3]);
      if (partner == q || data[8*partner+:3] != 3'd4 || data[8*partner+5+:3] != 3'(q)) begin
        $error("plant: cycle %0d: CZ on qubit %0d names qubit %0d, whose slot is %02h", cycle, q,
               partner, data[8*partner+:8]);
        errors++;
      end else if (q < partner) cz_count[q][partner]++;
    end
  endfunction

  function automatic int cz_total(input int a, input int b);
    return a < b ? cz_count[a][b] : cz_count[b][a];
  endfunction

  function automatic int apply_beat();
    int result;
    if (awg_tuser && cycle - last_end >= relax_cycles) jrb_plant_ground();
    if (awg_tuser) plan_extra();
    result = jrb_plant_beat(awg_tdata[31:0], awg_tdata[63:32]);
    extra_step(awg_tdata);
    return result;
  endfunction

  function automatic void window_step();
    bit close;
    close = 0;
    if (!adc_valid) begin
      win_invalid = 1;
      missing_beats++;
    end
    if (abort_now) begin
      win_invalid = 1;
      close = 1;
    end
    if (cycle == win_last) close = 1;
    if (!close) return;
    win_states = win_true_states;
    if (!win_invalid) begin
      win_states = decide(win_mask, win_true_states);
      if (win_states != win_true_states) misread_readouts++;
    end
    ro_done <= 1;
    ro_invalid <= win_invalid;
    ro_states <= win_states;
    ro_mask <= win_mask;
    ro_meas_cycle <= win_meas;
    ro_last_cycle <= cycle;
    if (win_invalid) invalid_readouts++;
    win_open = 0;
    if (stop_window == window_count && resume_after) adc_stopped = 0;
    window_count++;
  endfunction

  always @(posedge clk) begin
    int result;
    ro_done <= 0;
    if (!rst_n) begin
      win_open = 0;
      meas_early = 0;
      b_presented = 0;
      abort_now = 0;
      register_defaults();
    end else begin
      snoop();
      if (win_open && cycle >= win_first) window_step();
      if (awg_tvalid && awg_tready) begin
        check_cz(awg_tdata);
        if (meas_early) result = meas_early_result;
        else result = apply_beat();
        meas_early = 0;
        if (result[15:8] != 0) begin
          if (win_open) begin
            $error("plant: MEAS beat at cycle %0d while the window of cycle %0d is open", cycle,
                   win_meas);
            errors++;
          end
          win_open = 1;
          win_meas = cycle;
          win_first = cycle + longint'(ro_delay);
          win_last = win_first + longint'(ro_beats) - 1;
          win_invalid = 0;
          win_true_states = result[7:0];
          win_mask = result[15:8];
          if (win_first == cycle) window_step();
        end
        if (awg_tlast) last_end = cycle;
      end
    end
  end

  // ADC DRIVE
  // Values are set at the falling edge for the cycle whose rising edge follows. With RO_DELAY 0
  // window beat 0 is the cycle of the MEAS handshake, which the plant cannot see in advance, so
  // the MEAS beat is applied as soon as it is presented and beat 0 is driven in every cycle it
  // waits. Only the beat of the handshake cycle falls inside the window.
  always @(negedge clk) begin
    longint n;
    bit in_window;
    logic [71:0] beat;
    in_window = win_open && cycle >= win_first && cycle <= win_last;
    n = cycle - win_first;
    if (rst_n && !win_open && ro_delay == 0 && awg_tvalid && awg_tlast && holds_meas(
            awg_tdata
        )) begin
      if (!meas_early) meas_early_result = apply_beat();
      meas_early = 1;
      in_window = 1;
      n = 0;
    end
    if (in_window) begin
      if (stop_window == window_count && n >= stop_beat) adc_stopped = 1;
      if (n == 0) begin
        random_gap_beat = -1;
        if ($urandom_range(0, 99) < gap_percent)
          random_gap_beat = int'($urandom_range(0, ro_beats - 1));
        capture_beats  = 0;
        capture_window = window_count;
      end
      for (int k = 0; k < 6; k++) beat[12*k+:12] = 12'(jrb_plant_sample(int'(n), k));
      if (fixed_samples) for (int k = 0; k < 6; k++) beat[12*k+:12] = 12'(fixed_value);
      adc_valid = !adc_stopped && !(gap_window == window_count && n == gap_beat) &&
          n != random_gap_beat;
      adc_data = beat;
      capture_data[n] = beat;
      capture_valid[n] = adc_valid;
      capture_beats = int'(n) + 1;
    end else begin
      adc_valid = !adc_stopped && ($urandom_range(0, 99) >= idle_gap_percent);
      adc_data  = {$urandom, $urandom, $urandom};
    end
  end

endmodule
