module jrb_plant (
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    input  logic          awg_tvalid,
    input  logic          awg_tready,
    input  logic   [63:0] awg_tdata,
    input  logic          awg_tuser,
    input  logic          awg_tlast,
    input  longint        abort_cycle,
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
    random_gap_beat = -1;
    missing_beats = 0;
    invalid_readouts = 0;
    capture_beats = 0;
    capture_window = -1;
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

  function automatic void discard();
    win_open = 0;
    jrb_plant_ground();
  endfunction

  // AWG BEATS AND READOUT WINDOWS
  always @(posedge clk) begin
    int result;
    bit close;
    ro_done <= 0;
    if (!rst_n) begin
      win_open = 0;
    end else begin
      if (win_open && cycle >= win_first) begin
        close = 0;
        if (!adc_valid) win_invalid = 1;
        if (abort_cycle >= win_first && abort_cycle <= cycle) begin
          win_invalid = 1;
          close = 1;
        end
        if (cycle == win_last) close = 1;
        if (close) begin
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
        end
      end
      if (awg_tvalid && awg_tready) begin
        if (awg_tuser && cycle - last_end >= relax_cycles) jrb_plant_ground();
        result = jrb_plant_beat(awg_tdata[31:0], awg_tdata[63:32]);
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
          win_states = result[7:0];
          win_mask = result[15:8];
        end
        if (awg_tlast) last_end = cycle;
      end
    end
  end

  // ADC DRIVE
  // Values are set at the falling edge for the cycle whose rising edge follows.
  always @(negedge clk) begin
    longint n;
    logic [71:0] beat;
    if (win_open && cycle >= win_first && cycle <= win_last) begin
      n = cycle - win_first;
      if (stop_window == window_count && n >= stop_beat) adc_stopped = 1;
      if (n == 0) begin
        random_gap_beat = -1;
        if ($urandom_range(0, 99) < gap_percent)
          random_gap_beat = int'($urandom_range(0, ro_beats - 1));
        capture_beats  = 0;
        capture_window = window_count;
      end
      for (int k = 0; k < 6; k++) beat[12*k+:12] = 12'(jrb_plant_sample(int'(n), k));
      adc_valid = !adc_stopped && !(gap_window == window_count && n == gap_beat) &&
          n != random_gap_beat;
      adc_data = beat;
      if (!adc_valid) missing_beats++;
      capture_data[n] = beat;
      capture_valid[n] = adc_valid;
      capture_beats = int'(n) + 1;
    end else begin
      adc_valid = !adc_stopped && ($urandom_range(0, 99) >= idle_gap_percent);
      adc_data  = {$urandom, $urandom, $urandom};
    end
  end

endmodule
