// MEETING REQUESTS AND ACCESS LATENCIES
// Requests are issued at falling edges with the response ready taken high from the start, so
// every handshake cycle is known and the requests can be aimed at each other cycle by cycle.
localparam int REG_LATENCY = 3;  // AR to RVALID, later of AW and W to B
localparam int WEIGHT_READ_LATENCY = 8;
localparam int WEIGHT_WRITE_LATENCY = 9;

function automatic logic [15:0] weight_address(input int q, input int n);
  return REG_WEIGHT0 + 16'(32'h1000 * q + 4 * n);
endfunction

function automatic longint later_handshake();
  return (u_axil.aw_cycle > u_axil.w_cycle) ? u_axil.aw_cycle : u_axil.w_cycle;
endfunction

// A write alone, AW ahead of W by lag cycles (W ahead for a negative lag), answered with the
// given response and, for a latency above 0, exactly that many cycles after the later handshake.
task automatic timed_write(input logic [15:0] address, input logic [31:0] data, input int lag,
                           input logic [1:0] expected, input int latency, input string label);
  /*verilator no_inline_task*/
  logic [1:0] resp;
  @(negedge clk);
  u_axil.write_timed(address, data, lag < 0 ? -lag : 0, lag > 0 ? lag : 0, resp);
  check(resp === expected, $sformatf(
        "%s: write of 0x%0h answered %0d, expected %0d", label, address, resp, expected));
  check(u_axil.w_cycle - u_axil.aw_cycle == lag, $sformatf(
        "%s: AW in cycle %0d and W in %0d, aimed %0d apart", label, u_axil.aw_cycle,
        u_axil.w_cycle, lag));
  if (latency > 0)
    check(u_axil.b_cycle - later_handshake() == latency, $sformatf(
          "%s: B of the write of 0x%0h %0d cycles after the later handshake, expected %0d",
          label, address, u_axil.b_cycle - later_handshake(), latency));
endtask

task automatic timed_read(input logic [15:0] address, input logic [31:0] expected,
                          input logic [1:0] expected_resp, input int latency,
                          input string label);
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [ 1:0] resp;
  @(negedge clk);
  u_axil.read_timed(address, data, resp);
  check(resp === expected_resp, $sformatf(
        "%s: read of 0x%0h answered %0d, expected %0d", label, address, resp, expected_resp));
  if (expected_resp === RESP_OKAY)
    check(data === expected, $sformatf(
          "%s: read of 0x%0h gave 0x%08h, expected 0x%08h", label, address, data, expected));
  check(u_axil.r_cycle - u_axil.ar_cycle == latency, $sformatf(
        "%s: RVALID of the read of 0x%0h %0d cycles after AR, expected %0d", label, address,
        u_axil.r_cycle - u_axil.ar_cycle, latency));
endtask

// A write with AW and W together and a read, the read's AR aimed offset cycles after the
// write's handshake (before it for a negative offset).
task automatic write_meets_read(input logic [15:0] write_address, input logic [31:0] data,
                                input logic [15:0] read_address, input int offset,
                                output logic [1:0] write_resp, output logic [31:0] read_data,
                                output logic [1:0] read_resp);
  /*verilator no_inline_task*/
  @(negedge clk);
  fork
    begin
      repeat (offset < 0 ? -offset : 0) @(negedge clk);
      u_axil.write_timed(write_address, data, 0, 0, write_resp);
    end
    begin
      repeat (offset > 0 ? offset : 0) @(negedge clk);
      u_axil.read_timed(read_address, read_data, read_resp);
    end
  join
  check(u_axil.aw_cycle == u_axil.w_cycle && u_axil.ar_cycle - u_axil.aw_cycle == offset,
        $sformatf("AW %0d, W %0d and AR %0d, aimed at an offset of %0d", u_axil.aw_cycle,
                  u_axil.w_cycle, u_axil.ar_cycle, offset));
endtask

// EXACT LATENCIES ON AN IDLE ENGINE
task automatic test_meet_latency();
  /*verilator no_inline_task*/
  logic [15:0] read_addresses[$];
  logic [31:0] value;
  logic [31:0] pattern;
  longint previous;
  setup(default_cal());
  clear_errors();

  // register reads, refused ones included
  timed_read(REG_ID, ID_VALUE, RESP_OKAY, REG_LATENCY, "ID");
  timed_read(REG_VERSION, VERSION_VALUE, RESP_OKAY, REG_LATENCY, "VERSION");
  timed_read(REG_CTRL, 0, RESP_OKAY, REG_LATENCY, "CTRL");
  timed_read(REG_STATUS, 0, RESP_OKAY, REG_LATENCY, "STATUS");
  timed_read(REG_ERR, 0, RESP_OKAY, REG_LATENCY, "ERR");
  timed_read(REG_JOB_QMAP, QMAP_RESET, RESP_OKAY, REG_LATENCY, "JOB_QMAP");
  timed_read(REG_DUR_X90, cal.dur_x90, RESP_OKAY, REG_LATENCY, "DUR_X90");
  timed_read(REG_REP_DELAY, cal.rep_delay, RESP_OKAY, REG_LATENCY, "REP_DELAY");
  timed_read(REG_NCO_FTW0 + 12, tone_ftw_reg[3], RESP_OKAY, REG_LATENCY, "NCO_FTW3");
  timed_read(REG_LATE_OPS, 0, RESP_OKAY, REG_LATENCY, "LATE_OPS");
  timed_read(16'h01C, 0, RESP_SLVERR, REG_LATENCY, "unmapped 0x01C");
  expect_err(ERR_ADDR, "unmapped read");

  // register writes, AW and W in either order or together
  for (int lag = -2; lag <= 2; lag++) begin
    string label = $sformatf("lag %0d", lag);
    pattern = 32'h5A00_0000 + 32'(lag + 16);
    timed_write(REG_JOB_SEED_LO, pattern, lag, RESP_OKAY, REG_LATENCY, {label, " JOB_SEED_LO"});
    timed_read(REG_JOB_SEED_LO, pattern, RESP_OKAY, REG_LATENCY, {label, " JOB_SEED_LO"});
    timed_write(REG_SETTLE, 32'(100 + lag), lag, RESP_OKAY, REG_LATENCY, {label, " SETTLE"});
    timed_read(REG_SETTLE, 32'(100 + lag), RESP_OKAY, REG_LATENCY, {label, " SETTLE"});
    timed_write(REG_IRQ_MASK, 32'(lag + 2), lag, RESP_OKAY, REG_LATENCY, {label, " IRQ_MASK"});
    timed_write(REG_ERR, 0, lag, RESP_OKAY, REG_LATENCY, {label, " ERR"});
    timed_write(16'h7FFC, 1, lag, RESP_SLVERR, REG_LATENCY, {label, " unmapped 0x7FFC"});
    expect_err(ERR_ADDR, {label, " unmapped write"});
  end
  u_axil.write_ok(REG_IRQ_MASK, 0);
  u_axil.write_ok(REG_SETTLE, cal.settle);

  // weight reads and writes that wait for nothing
  for (int q = 0; q < 8; q += 3)
  for (int n = 0; n < 24; n += 7)
  timed_read(weight_address(q, n), weight_shadow[q][n], RESP_OKAY, WEIGHT_READ_LATENCY, $sformatf(
             "weight %0d of tone %0d", n, q));
  for (int lag = -2; lag <= 2; lag++) begin
    int q = lag + 4;
    int n = 1019 - lag;
    string label = $sformatf("lag %0d weight %0d of tone %0d", lag, n, q);
    pattern = {16'(lag * 301 + 7), 16'(12345 - lag)};
    timed_write(weight_address(q, n), pattern, lag, RESP_OKAY, WEIGHT_WRITE_LATENCY, label);
    weight_shadow[q][n] = pattern;
    weight_known[q][n]  = 1;
    timed_read(weight_address(q, n), pattern, RESP_OKAY, WEIGHT_READ_LATENCY, label);
  end

  // a new AW and W from the cycle after the B handshake, a new AR from the cycle after R
  for (int k = 0; k < 6; k++) begin
    bit weight = k >= 3;
    logic [15:0] address = weight ? weight_address(k, 200 + k) : REG_NCO_PHASE0 + 16'(4 * k);
    int latency = weight ? WEIGHT_WRITE_LATENCY : REG_LATENCY;
    logic [1:0] resp;
    @(negedge clk);
    u_axil.write_timed(address, 32'hC0DE_0000 + 32'(k), 0, 0, resp);
    previous = u_axil.b_cycle;
    u_axil.write_timed(address, 32'hC0DE_1000 + 32'(k), 0, 0, resp);
    check(resp === RESP_OKAY && u_axil.aw_cycle == previous + 1 && u_axil.w_cycle == previous + 1,
          $sformatf("write %0d back to back: AW %0d and W %0d after the B handshake in %0d", k,
                    u_axil.aw_cycle, u_axil.w_cycle, previous));
    check(u_axil.b_cycle - u_axil.aw_cycle == latency, $sformatf(
          "write %0d back to back: B %0d cycles after the handshake, expected %0d", k,
          u_axil.b_cycle - u_axil.aw_cycle, latency));
    if (weight) begin
      weight_shadow[k][200+k] = 32'hC0DE_1000 + 32'(k);
      weight_known[k][200+k]  = 1;
    end else tone_phase_reg[k] = 32'hC0DE_1000 + 32'(k);
    @(negedge clk);
    u_axil.read_timed(address, value, resp);
    previous = u_axil.r_cycle;
    u_axil.read_timed(address, value, resp);
    check(resp === RESP_OKAY && value === 32'hC0DE_1000 + 32'(k), $sformatf(
          "read %0d back to back gave 0x%0h answered %0d", k, value, resp));
    check(u_axil.ar_cycle == previous + 1, $sformatf(
          "read %0d back to back: AR in %0d after the R handshake in %0d", k, u_axil.ar_cycle,
          previous));
    check(u_axil.r_cycle - u_axil.ar_cycle == (weight ? WEIGHT_READ_LATENCY : REG_LATENCY),
          $sformatf("read %0d back to back: RVALID %0d cycles after AR", k,
                    u_axil.r_cycle - u_axil.ar_cycle));
  end
  u_axil.read_expect(REG_ERR, 0, RESP_OKAY);
endtask

// WEIGHT READ MEETING A WEIGHT WRITE
// The read's AR is aimed from 12 cycles before to 12 cycles after the write's handshake, at
// the word written, at another word of its row and at a word of another tone. The access in
// flight finishes first, the write goes first when both come in the same cycle, and the one
// that goes first keeps its exact latency.
task automatic weight_meeting(input int placement, input int offset, input int round);
  /*verilator no_inline_task*/
  int q = 2;
  int n = 4 * (3 + round % 3) + 1;
  int read_q;
  int read_n;
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] expected;
  logic [31:0] data;
  logic [1:0] write_resp;
  logic [1:0] read_resp;
  string label;
  read_q = placement == 2 ? 6 : q;
  read_n = placement == 1 ? n + 1 : n;
  label = $sformatf("%s, read %0d cycles after the write",
                    placement == 0 ? "same word" : placement == 1 ? "same row" : "other tone",
                    offset);
  old_value = weight_shadow[read_q][read_n];
  new_value = {16'(round * 2311 + offset), 16'(placement * 4099 - offset)};
  write_meets_read(weight_address(q, n), new_value, weight_address(read_q, read_n), offset,
                   write_resp, data, read_resp);
  weight_shadow[q][n] = new_value;
  weight_known[q][n] = 1;
  expected = (placement == 0 && offset >= 0) ? new_value : old_value;
  check(write_resp === RESP_OKAY && read_resp === RESP_OKAY, $sformatf(
        "%s: write answered %0d and read %0d", label, write_resp, read_resp));
  check(data === expected, $sformatf(
        "%s: read gave 0x%08h, expected 0x%08h (old 0x%08h, new 0x%08h)", label, data, expected,
        old_value, new_value));
  if (offset >= 0 || offset <= -WEIGHT_WRITE_LATENCY)
    check(u_axil.b_cycle - u_axil.aw_cycle == WEIGHT_WRITE_LATENCY, $sformatf(
          "%s: B %0d cycles after the write handshake, expected %0d", label,
          u_axil.b_cycle - u_axil.aw_cycle, WEIGHT_WRITE_LATENCY));
  else
    check(u_axil.b_cycle - u_axil.aw_cycle >= WEIGHT_WRITE_LATENCY, $sformatf(
          "%s: B %0d cycles after the write handshake", label, u_axil.b_cycle - u_axil.aw_cycle));
  if (offset < 0 || offset >= WEIGHT_WRITE_LATENCY + 1)
    check(u_axil.r_cycle - u_axil.ar_cycle == WEIGHT_READ_LATENCY, $sformatf(
          "%s: RVALID %0d cycles after AR, expected %0d", label, u_axil.r_cycle - u_axil.ar_cycle,
          WEIGHT_READ_LATENCY));
  else
    check(u_axil.r_cycle - u_axil.ar_cycle >= WEIGHT_READ_LATENCY, $sformatf(
          "%s: RVALID %0d cycles after AR", label, u_axil.r_cycle - u_axil.ar_cycle));
endtask

task automatic test_meet_weights();
  /*verilator no_inline_task*/
  logic [31:0] value;
  setup(default_cal());
  clear_errors();
  for (int round = 0; round < 2; round++)
  for (int placement = 0; placement < 3; placement++)
  for (int offset = -12; offset <= 12; offset++) weight_meeting(placement, offset, round);

  // random placements and offsets
  for (int i = 0; i < 150; i++)
  weight_meeting($urandom_range(0, 2), $urandom_range(0, 24) - 12, 2 + $urandom_range(0, 5));

  // every word touched reads back as last written
  for (int q = 0; q < 8; q++)
  for (int n = 0; n < 28; n++)
  if (weight_known[q][n])
    u_axil.read_expect(weight_address(q, n), weight_shadow[q][n], RESP_OKAY);
  u_axil.read_ok(REG_ERR, value);
  check(value == 0, $sformatf("ERR 0x%0h after the weight accesses", value));
endtask

// PUSH MEETING A WEIGHT READ
// A PUSH while a weight read is in flight waits until the read has returned its word. In the
// same cycle the PUSH goes first, so an accepted PUSH makes the read refused with BUSY and a
// refused one lets it be served. A read a few cycles after the PUSH meets the cycle the engine
// turns busy and may go either way, and a later one is refused.
localparam int PUSH_FREE_LAST = 5;  // last read offset after the PUSH that may still be served

task automatic push_meets_read(input int offset, input bit good, input int id,
                               inout int first_refused);
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] data;
  logic [31:0] err;
  logic [1:0] push_resp;
  logic [1:0] read_resp;
  string label;
  label = $sformatf("%s PUSH, weight read %0d cycles after it", good ? "good" : "bad", offset);
  job = rb_job(id, 8'h01, 1, 1, 1);
  if (!good) job.mask = 0;
  stage(job);
  write_meets_read(REG_CTRL, 32'h1, weight_address(7, 13), offset, push_resp, data, read_resp);
  if (push_resp === RESP_OKAY) u_sb.add_job(job, u_axil.b_cycle);
  check(push_resp === (good ? RESP_OKAY : RESP_SLVERR), $sformatf(
        "%s: PUSH answered %0d", label, push_resp));
  if (read_resp === RESP_OKAY)
    check(data === weight_shadow[7][13], $sformatf(
          "%s: read gave 0x%08h, expected 0x%08h", label, data, weight_shadow[7][13]));
  if (offset < 0 || !good) begin
    check(read_resp === RESP_OKAY, $sformatf("%s: read answered %0d", label, read_resp));
    if (offset < 0)
      check(u_axil.r_cycle - u_axil.ar_cycle == WEIGHT_READ_LATENCY, $sformatf(
            "%s: RVALID %0d cycles after AR, expected %0d", label,
            u_axil.r_cycle - u_axil.ar_cycle, WEIGHT_READ_LATENCY));
    if (offset < 0 && good)
      check(u_axil.b_cycle >= u_axil.r_cycle, $sformatf(
            "%s: PUSH answered in cycle %0d, before the read returned its word in %0d", label,
            u_axil.b_cycle, u_axil.r_cycle));
  end else if (offset == 0 || offset > PUSH_FREE_LAST) begin
    check(read_resp === RESP_SLVERR, $sformatf(
          "%s: read answered %0d, expected SLVERR", label, read_resp));
  end
  if (good && offset > 0) begin
    if (read_resp === RESP_SLVERR && first_refused < 0) first_refused = offset;
    check(!(read_resp === RESP_OKAY && first_refused >= 0), $sformatf(
          "%s: served after a read at offset %0d was refused", label, first_refused));
  end
  u_axil.read_ok(REG_ERR, err);
  check(err == ((good ? 0 : 1 << ERR_DESC) | (read_resp === RESP_SLVERR ? 1 << ERR_BUSY : 0)),
        $sformatf("%s: ERR 0x%0h", label, err));
  u_axil.write_ok(REG_ERR, err);
  wait_done(20000);
endtask

task automatic test_meet_push_read();
  /*verilator no_inline_task*/
  cal_t value;
  int first_refused;
  value = default_cal();
  value.rep_delay = 20;
  value.settle = 20;
  setup(value);
  clear_errors();
  first_refused = -1;
  for (int offset = -10; offset <= 10; offset++)
  push_meets_read(offset, 1'b1, 500 + offset + 10, first_refused);
  for (int offset = -3; offset <= 3; offset++)
  push_meets_read(offset, 1'b0, 530 + offset, first_refused);
  $display("[%0d] first refused weight read %0d cycles after the PUSH", cycle, first_refused);
endtask

// WEIGHT ACCESSES IN A READOUT WINDOW
// Refused with BUSY and without effect, and the window is integrated with the weights it
// started with. A read and a write come together, then reads back to back to the window end.
task automatic test_meet_window();
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] data;
  logic [31:0] err;
  logic [31:0] missed_before;
  logic [31:0] missed_after;
  logic [1:0] write_resp;
  logic [1:0] read_resp;
  int refused;
  setup(default_cal());
  clear_errors();
  for (int q = 0; q < 8; q++)
  for (int n = 0; n < int'(cal.ro_beats); n++) write_weight(q, n, weight_pattern(q, n, 1));
  u_axil.read_ok(REG_MISSED_READOUTS, missed_before);
  for (int pass = 0; pass < 2; pass++) begin
    string label = $sformatf("pass %0d", pass);
    job = rb_job(540 + pass, 8'hFF, 1, 1, 1);
    push(job);
    `JRB_WAIT_FOR(u_plant.win_open && cycle >= u_plant.win_first + 2 * pass, 50000)
    write_meets_read(weight_address(pass, 5), 32'h1357_2468, weight_address(pass + 2, 6), 0,
                     write_resp, data, read_resp);
    check(u_axil.aw_cycle >= u_plant.win_first && u_axil.aw_cycle <= u_plant.win_last, $sformatf(
          "%s: the accesses came in cycle %0d, outside the window %0d to %0d", label,
          u_axil.aw_cycle, u_plant.win_first, u_plant.win_last));
    check(write_resp === RESP_SLVERR && read_resp === RESP_SLVERR, $sformatf(
          "%s: weight write answered %0d and read %0d in the window", label, write_resp,
          read_resp));
    refused = 0;
    while (u_plant.win_open) begin
      @(negedge clk);
      u_axil.read_timed(weight_address(pass + 4, refused % 24), data, read_resp);
      check(read_resp === RESP_SLVERR, $sformatf(
            "%s: weight read %0d in the window answered %0d", label, refused, read_resp));
      refused++;
    end
    wait_done(50000);
    u_axil.read_ok(REG_ERR, err);
    check(err == (1 << ERR_BUSY), $sformatf("%s: ERR 0x%0h, expected BUSY alone", label, err));
    u_axil.write_ok(REG_ERR, err);
    check(u_plant.capture_beats == int'(cal.ro_beats), $sformatf(
          "%s: window of %0d beats captured", label, u_plant.capture_beats));
    check_window_iq(8'hFF, label);
    u_axil.read_expect(weight_address(pass, 5), weight_shadow[pass][5], RESP_OKAY);
  end
  u_axil.read_ok(REG_MISSED_READOUTS, missed_after);
  check(missed_after == missed_before, $sformatf(
        "MISSED_READOUTS went from %0d to %0d", missed_before, missed_after));
endtask

// WEIGHT ACCESSES IN THE FIRST CYCLE AFTER RESET
// Served with the contents kept through reset, a read and a write of one word in that cycle
// included, where the write goes first. Reset comes once on an idle engine and once in a job.
task automatic test_meet_reset_weights();
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] data;
  logic [1:0] write_resp;
  logic [1:0] read_resp;
  setup(default_cal());
  for (int pass = 0; pass < 4; pass++) begin
    int q = pass + 1;
    int n = 3 * pass + 2;
    int read_n = pass % 2 == 0 ? n : n + 1;
    logic [31:0] value = 32'h2400_0100 + 32'(pass);
    string label = $sformatf("pass %0d", pass);
    if (pass >= 2) begin
      job = rb_job(550 + pass, 8'hFF, 2, 2, 2);
      push(job);
      `JRB_WAIT_FOR(u_sb.shots_seen >= 1 && u_sb.state == 1, 50000)
    end
    apply_reset(3);
    fork
      u_axil.write_timed(weight_address(q, n), value, 0, 0, write_resp);
      u_axil.read_timed(weight_address(q, read_n), data, read_resp);
    join
    check(u_axil.aw_cycle == reset_release_cycle && u_axil.w_cycle == reset_release_cycle &&
          u_axil.ar_cycle == reset_release_cycle, $sformatf(
          "%s: AW %0d, W %0d and AR %0d, reset ended in %0d", label, u_axil.aw_cycle,
          u_axil.w_cycle, u_axil.ar_cycle, reset_release_cycle));
    check(write_resp === RESP_OKAY && read_resp === RESP_OKAY, $sformatf(
          "%s: weight write answered %0d and read %0d in the first cycle", label, write_resp,
          read_resp));
    check(u_axil.b_cycle - u_axil.aw_cycle == WEIGHT_WRITE_LATENCY, $sformatf(
          "%s: B %0d cycles after the handshake", label, u_axil.b_cycle - u_axil.aw_cycle));
    check(data === (read_n == n ? value : weight_shadow[q][read_n]), $sformatf(
          "%s: read gave 0x%08h (written 0x%08h, kept 0x%08h)", label, data, value,
          weight_shadow[q][read_n]));
    weight_shadow[q][n] = value;
    u_axil.read_expect(weight_address(q, n), value, RESP_OKAY);
    u_axil.read_expect(weight_address(7 - q, 23 - n), weight_shadow[7-q][23-n], RESP_OKAY);
    u_axil.read_expect(REG_ERR, 0, RESP_OKAY);
    write_cal_registers(default_cal());
  end
  job = rb_job(559, 8'hFF, 1, 1, 1);
  push(job);
  wait_done(50000);
  check_window_iq(8'hFF, "after the resets");
endtask

// REGISTER MEETINGS
// A register read and write aimed at each other, the W1C of an ERR or IRQ_STATUS bit against
// the event that sets it, and an ABORT with a refused PUSH in one CTRL write.
task automatic reg_read_meets_write(input int offset);
  /*verilator no_inline_task*/
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] data;
  logic [1:0] write_resp;
  logic [1:0] read_resp;
  string label;
  label = $sformatf("SETTLE read %0d cycles after its write", offset);
  u_axil.read_ok(REG_SETTLE, old_value);
  new_value = old_value + 32'd7;
  write_meets_read(REG_SETTLE, new_value, REG_SETTLE, offset, write_resp, data, read_resp);
  check(write_resp === RESP_OKAY && read_resp === RESP_OKAY, $sformatf(
        "%s: write answered %0d and read %0d", label, write_resp, read_resp));
  check(u_axil.b_cycle - u_axil.aw_cycle == REG_LATENCY &&
        u_axil.r_cycle - u_axil.ar_cycle == REG_LATENCY, $sformatf(
        "%s: B %0d cycles after AW, RVALID %0d after AR", label, u_axil.b_cycle - u_axil.aw_cycle,
        u_axil.r_cycle - u_axil.ar_cycle));
  // The read samples the cycle after AR, and the write takes effect in the cycle of B.
  if (offset + 1 < REG_LATENCY)
    check(data === old_value, $sformatf("%s: read 0x%0h, expected the old 0x%0h", label, data,
                                        old_value));
  else if (offset + 1 > REG_LATENCY)
    check(data === new_value, $sformatf("%s: read 0x%0h, expected the new 0x%0h", label, data,
                                        new_value));
  else
    check(data === old_value || data === new_value, $sformatf(
          "%s: read 0x%0h, neither 0x%0h nor 0x%0h", label, data, old_value, new_value));
  u_axil.read_expect(REG_SETTLE, new_value, RESP_OKAY);
endtask

// An unmapped read sets ERR.ADDR and IRQ_STATUS.error, and a W1C of the bit is aimed from well
// before to well after it. The event is never lost, so the bit either stays set or was seen
// on irq before it was cleared, and later W1Cs leave it clear.
task automatic w1c_meets_event(input bit irq_status, input int offset, inout int first_clear);
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [31:0] after;
  logic [1:0] write_resp;
  logic [1:0] read_resp;
  logic [15:0] address;
  logic [31:0] bit_mask;
  bit irq_seen;
  bit kept;
  string label;
  address = irq_status ? REG_IRQ_STATUS : REG_ERR;
  bit_mask = irq_status ? 32'h4 : 32'h1 << ERR_ADDR;
  label = $sformatf("%s W1C %0d cycles after the unmapped read", irq_status ? "IRQ_STATUS" : "ERR",
                    offset);
  u_axil.write_ok(REG_ERR, 32'hFFFF_FFFF);
  u_axil.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  repeat (2) @(posedge clk);
  check(!irq, $sformatf("%s: irq high before the event", label));
  irq_seen = 0;
  fork
    begin
      // the W1C is aimed at the read, so its AR is the offset's reference
      @(negedge clk);
      fork
        begin
          repeat (offset > 0 ? offset : 0) @(negedge clk);
          u_axil.write_timed(address, bit_mask, 0, 0, write_resp);
        end
        begin
          repeat (offset < 0 ? -offset : 0) @(negedge clk);
          u_axil.read_timed(16'h01C, data, read_resp);
        end
      join
    end
    repeat (40) begin
      @(posedge clk);
      if (irq) irq_seen = 1;
    end
  join
  check(u_axil.aw_cycle - u_axil.ar_cycle == offset, $sformatf(
        "%s: AW %0d and AR %0d", label, u_axil.aw_cycle, u_axil.ar_cycle));
  check(write_resp === RESP_OKAY && read_resp === RESP_SLVERR, $sformatf(
        "%s: W1C answered %0d and the unmapped read %0d", label, write_resp, read_resp));
  u_axil.read_ok(address, after);
  kept = (after & bit_mask) != 0;
  if (irq_status)
    check(kept || irq_seen, $sformatf("%s: the error event was lost, irq never rose", label));
  if (!kept && first_clear == 99) first_clear = offset;
  check(!(kept && first_clear != 99), $sformatf(
        "%s: the bit stayed set after a W1C %0d cycles after the read had cleared it", label,
        first_clear));
endtask

task automatic test_meet_regs();
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] value;
  logic [1:0] resp;
  int first_clear;
  setup(default_cal());
  clear_errors();

  // read and write of one register
  for (int offset = -3; offset <= 6; offset++) reg_read_meets_write(offset);
  u_axil.write_ok(REG_SETTLE, cal.settle);

  // read and write of two registers in the same cycle
  for (int k = 0; k < 4; k++) begin
    logic [31:0] data;
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    write_meets_read(REG_JOB_SHOTS, 32'(100 + k), REG_JOB_NSEQ, 0, write_resp, data, read_resp);
    check(write_resp === RESP_OKAY && read_resp === RESP_OKAY && data === 32'(k == 0 ? 0 : 7 + k),
          $sformatf("JOB_SHOTS write and JOB_NSEQ read %0d answered %0d and %0d, read 0x%0h", k,
                    write_resp, read_resp, data));
    u_axil.write_ok(REG_JOB_NSEQ, 32'(8 + k));
    u_axil.read_expect(REG_JOB_SHOTS, 32'(100 + k), RESP_OKAY);
  end

  // W1C against the event that sets the bit
  u_axil.write_ok(REG_IRQ_MASK, 32'h4);
  for (int target = 0; target < 2; target++) begin
    first_clear = 99;
    for (int offset = -8; offset <= 8; offset++) w1c_meets_event(target[0], offset, first_clear);
    check(first_clear > -8 && first_clear < 99, $sformatf(
          "%s W1C: no change of outcome over the offsets (first clear at %0d)",
          target ? "IRQ_STATUS" : "ERR", first_clear));
    $display("[%0d] %s W1C first leaves the bit clear %0d cycles after the unmapped read", cycle,
             target ? "IRQ_STATUS" : "ERR", first_clear);
  end
  u_axil.write_ok(REG_IRQ_MASK, 0);
  clear_errors();

  // ABORT with a PUSH of a bad descriptor: neither is done
  job = rb_job(560, 8'hFF, 2, 2, 2);
  job.len[1] = 20;
  push(job);
  job = rb_job(561, 8'h00, 1, 1, 1);
  stage(job);
  `JRB_WAIT_FOR(u_sb.shots_seen >= 1, 50000)
  u_axil.write(REG_CTRL, 32'h3, 4'h1, resp);
  check(resp === RESP_SLVERR, $sformatf("ABORT with a bad PUSH answered %0d", resp));
  expect_err(ERR_DESC, "ABORT with a bad PUSH");
  u_axil.read_ok(REG_STATUS, value);
  check(value[STATUS_ABORTING] == 0 && value[STATUS_BUSY] == 1, $sformatf(
        "STATUS 0x%0h after ABORT with a bad PUSH", value));
  wait_done(100000);

  // ABORT with a PUSH over the queue limit: neither is done
  job = rb_job(562, 8'hFF, 2, 2, 3);
  job.len[1] = 30;
  push(job);
  for (int i = 0; i < 3; i++) push(rb_job(563 + i, 8'h01, 1, 1, 1));
  job = rb_job(566, 8'h01, 1, 1, 1);
  stage(job);
  u_axil.read_ok(REG_STATUS, value);
  check(value[3:1] == 4, $sformatf("STATUS 0x%0h, expected four jobs", value));
  u_axil.write(REG_CTRL, 32'h3, 4'h1, resp);
  check(resp === RESP_SLVERR, $sformatf("ABORT with a fifth PUSH answered %0d", resp));
  expect_err(ERR_OVERFLOW, "ABORT with a fifth PUSH");
  u_axil.read_ok(REG_STATUS, value);
  check(value[STATUS_ABORTING] == 0 && value[3:1] == 4, $sformatf(
        "STATUS 0x%0h after ABORT with a fifth PUSH", value));
  wait_done(200000);
endtask

// CALIBRATION WRITES AND WEIGHT READS AT THE END OF A JOB
// Issued back to back from the last window on, so that they meet the cycle the engine turns
// idle. Each is served with its effect or refused with BUSY and none, and once one is served
// every later one is.
task automatic test_meet_idle_edge();
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] err;
  bit any_refused;
  setup(default_cal());
  clear_errors();
  for (int pass = 0; pass < 4; pass++) begin
    string label = $sformatf("pass %0d", pass);
    int window;
    int served_writes;
    int refused_writes;
    int served_reads;
    int refused_reads;
    if (pass > 0) write_cal_registers(default_cal());
    job = rb_job(570 + pass, 8'hFF, 1, 1, 1);
    job.reset_en = pass % 2;
    push(job);
    window = u_plant.window_count;
    `JRB_WAIT_FOR(u_plant.window_count > window, 50000)
    repeat (pass * 2) @(negedge clk);
    served_writes = 0;
    refused_writes = 0;
    served_reads = 0;
    refused_reads = 0;
    fork
      for (int i = 0; i < 30; i++) begin
        logic [15:0] address = REG_NCO_PHASE0 + 16'(4 * (i % 8));
        logic [31:0] value = 32'h7700_0000 + 32'(pass * 256 + i);
        logic [1:0] resp;
        @(negedge clk);
        u_axil.write_timed(address, value, 0, 0, resp);
        if (resp === RESP_OKAY) begin
          served_writes++;
          tone_phase_reg[i%8] = value;
        end else begin
          refused_writes++;
          check(served_writes == 0, $sformatf(
                "%s: calibration write %0d refused after %0d were served", label, i,
                served_writes));
        end
        check(resp === RESP_OKAY || resp === RESP_SLVERR, $sformatf(
              "%s: write %0d answered %0d", label, i, resp));
      end
      for (int i = 0; i < 16; i++) begin
        logic [31:0] data;
        logic [1:0] resp;
        @(negedge clk);
        u_axil.read_timed(weight_address(i % 8, i), data, resp);
        if (resp === RESP_OKAY) begin
          served_reads++;
          check(data === weight_shadow[i%8][i], $sformatf(
                "%s: weight read %0d gave 0x%0h, expected 0x%0h", label, i, data,
                weight_shadow[i%8][i]));
        end else begin
          refused_reads++;
          check(served_reads == 0, $sformatf(
                "%s: weight read %0d refused after %0d were served", label, i, served_reads));
        end
      end
    join
    $display("[%0d] %s: %0d calibration writes and %0d weight reads refused before the engine was idle",
             cycle, label, refused_writes, refused_reads);
    check(served_writes > 0 && served_reads > 0, $sformatf(
          "%s: %0d writes and %0d reads served", label, served_writes, served_reads));
    check(refused_writes + refused_reads > 0, $sformatf(
          "%s: every access was served, so none met the busy engine", label));
    for (int q = 0; q < 8; q++)
    u_axil.read_expect(REG_NCO_PHASE0 + 16'(4 * q), tone_phase_reg[q], RESP_OKAY);
    u_axil.read_ok(REG_ERR, err);
    any_refused = refused_writes + refused_reads > 0;
    check(err == (any_refused ? 1 << ERR_BUSY : 0), $sformatf(
          "%s: ERR 0x%0h with %0d refusals", label, err, refused_writes + refused_reads));
    u_axil.write_ok(REG_ERR, err);
    wait_done(20000);
  end
  write_cal_registers(default_cal());
  job = rb_job(579, 8'hFF, 1, 1, 1);
  push(job);
  wait_done(50000);
  check_window_iq(8'hFF, "after the calibration writes");
endtask

// STATUS TIMING
// A read samples the cycle after its AR, and a write takes effect in the cycle of its B, so a
// read 2 cycles after the write's handshake meets the write and may see either value, earlier
// reads see the old value and later ones the new. irq follows IRQ_STATUS and IRQ_MASK one
// cycle later, so it changes 1 or 2 cycles after B, and STATUS.BUSY, one cycle behind the
// engine, rises 1 or 2 cycles after the B of a PUSH.
task automatic irq_after_write(input logic [15:0] address, input logic [31:0] data,
                               input logic [31:0] old_value, input logic [31:0] new_value,
                               input bit rises, input string label);
  /*verilator no_inline_task*/
  logic [31:0] read_data[7];
  longint change[7];
  for (int k = 0; k < 7; k++) begin
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    longint hs;
    u_axil.write_ok(REG_IRQ_MASK, rises ? 0 : 32'h4);
    u_axil.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    u_axil.read(16'h01C, read_data[k], read_resp);
    u_axil.write_ok(REG_ERR, 32'hFFFF_FFFF);
    repeat (3) @(posedge clk);
    check(irq == !rises, $sformatf("%s: irq %0b before the write", label, irq));
    change[k] = -1;
    fork
      write_meets_read(address, data, address, k, write_resp, read_data[k], read_resp);
      begin
        @(negedge clk);
        repeat (30) begin
          @(posedge clk);
          if (irq == rises && change[k] < 0) change[k] = cycle;
        end
      end
    join
    hs = u_axil.aw_cycle;
    check(change[k] - u_axil.b_cycle == 1 || change[k] - u_axil.b_cycle == 2, $sformatf(
          "%s: irq changed in cycle %0d, B of the write in %0d", label, change[k],
          u_axil.b_cycle));
    check(u_axil.b_cycle - hs == REG_LATENCY, $sformatf(
          "%s: B %0d cycles after the handshake", label, u_axil.b_cycle - hs));
    if (k < REG_LATENCY - 1)
      check(read_data[k] === old_value, $sformatf(
            "%s: read %0d after the write gave 0x%0h, expected the old 0x%0h", label, k,
            read_data[k], old_value));
    else if (k > REG_LATENCY - 1)
      check(read_data[k] === new_value, $sformatf(
            "%s: read %0d after the write gave 0x%0h, expected the new 0x%0h", label, k,
            read_data[k], new_value));
    else if (read_data[k] === new_value)
      // the register held the new value in the cycle of B
      check(change[k] - u_axil.b_cycle == 1, $sformatf(
            "%s: the read meeting the write saw the new value, irq changed %0d cycles after B",
            label, change[k] - u_axil.b_cycle));
    else
      check(read_data[k] === old_value && change[k] - u_axil.b_cycle == 2, $sformatf(
            "%s: the read meeting the write gave 0x%0h, irq changed %0d cycles after B", label,
            read_data[k], change[k] - u_axil.b_cycle));
  end
endtask

// STATUS.BUSY after a PUSH, and a calibration write right behind the PUSH. A read sampling a
// cycle before B sees the engine idle, and one sampling B + 2 or later sees it busy. The strict
// form requires busy with one job from the cycle of B, where the job is queued.
task automatic status_after_push(input bit strict);
  /*verilator no_inline_task*/
  job_desc_t job;
  logic [31:0] value;
  logic [31:0] err;
  int busy_from;
  busy_from = -1;
  for (int k = 0; k < 7; k++) begin
    logic [1:0] push_resp;
    logic [1:0] read_resp;
    logic [1:0] cal_resp;
    logic [31:0] settle;
    string label = $sformatf("STATUS read %0d cycles after the PUSH", k);
    job = rb_job(580 + k, 8'h01, 1, 1, 1);
    stage(job);
    write_meets_read(REG_CTRL, 32'h1, REG_STATUS, k, push_resp, value, read_resp);
    check(push_resp === RESP_OKAY && read_resp === RESP_OKAY, $sformatf(
          "%s: PUSH answered %0d and the read %0d", label, push_resp, read_resp));
    if (push_resp === RESP_OKAY) u_sb.add_job(job, u_axil.b_cycle);
    if (k < REG_LATENCY - 1)
      check(value[STATUS_BUSY] == 0, $sformatf("%s: STATUS 0x%0h busy", label, value));
    else if (k > REG_LATENCY || (strict && k >= REG_LATENCY - 1))
      check(value[STATUS_BUSY] == 1 && value[3:1] == 1, $sformatf(
            "%s: STATUS 0x%0h, expected busy with one job", label, value));
    if (value[STATUS_BUSY] && busy_from < 0) busy_from = k;
    check(!(busy_from >= 0 && !value[STATUS_BUSY]), $sformatf(
          "%s: STATUS 0x%0h idle after a read at %0d saw it busy", label, value, busy_from));

    // a calibration write right behind the PUSH, served with its effect or refused without
    u_axil.write_timed(REG_SETTLE, 32'(300 + k), 0, 0, cal_resp);
    u_axil.read_ok(REG_SETTLE, settle);
    u_axil.read_ok(REG_ERR, err);
    if (cal_resp === RESP_OKAY)
      check(settle == 32'(300 + k) && err == 0, $sformatf(
            "%s: SETTLE write behind the PUSH served, SETTLE %0d, ERR 0x%0h", label, settle, err));
    else
      check(cal_resp === RESP_SLVERR && settle == cal.settle && err == (1 << ERR_BUSY), $sformatf(
            "%s: SETTLE write behind the PUSH answered %0d, SETTLE %0d, ERR 0x%0h", label,
            cal_resp, settle, err));
    u_axil.write_ok(REG_ERR, err);
    wait_done(20000);
    u_axil.write_ok(REG_SETTLE, cal.settle);
  end
  $display("[%0d] STATUS first read busy %0d cycles after the PUSH handshake", cycle, busy_from);
endtask

task automatic test_meet_status();
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [1:0] resp;
  setup(default_cal());
  clear_errors();

  // irq from IRQ_MASK and from a W1C of IRQ_STATUS
  irq_after_write(REG_IRQ_MASK, 32'h4, 0, 32'h4, 1'b1, "IRQ_MASK enabling error");
  irq_after_write(REG_IRQ_STATUS, 32'h4, 32'h4, 0, 1'b0, "W1C of IRQ_STATUS.error");
  u_axil.write_ok(REG_IRQ_MASK, 0);

  // IRQ_STATUS.error is set again by an event whose ERR bit is already set
  clear_errors();
  u_axil.write_ok(REG_IRQ_MASK, 32'h4);
  u_axil.read(16'h01C, value, resp);
  u_axil.read_expect(REG_IRQ_STATUS, 32'h4, RESP_OKAY);
  u_axil.write_ok(REG_IRQ_STATUS, 32'h4);
  repeat (3) @(posedge clk);
  check(!irq, "irq high after the W1C of IRQ_STATUS.error");
  u_axil.write(16'h0400, 32'h1, 4'hF, resp);
  check(resp === RESP_SLVERR, $sformatf("write of unmapped 0x400 answered %0d", resp));
  u_axil.read_expect(REG_IRQ_STATUS, 32'h4, RESP_OKAY);
  repeat (2) @(posedge clk);
  check(irq, "irq low after a second ADDR refusal with ERR.ADDR already set");
  u_axil.read_expect(REG_ERR, 32'h1 << ERR_ADDR, RESP_OKAY);
  u_axil.write_ok(REG_IRQ_MASK, 0);
  clear_errors();

  status_after_push(1'b0);
endtask

// STATUS.BUSY rises in the cycle of the PUSH's B, because the queued job counts as busy, which
// a read 2 cycles after the PUSH's handshake samples.
task automatic test_meet_busy_lag();
  /*verilator no_inline_task*/
  setup(default_cal());
  clear_errors();
  status_after_push(1'b1);
endtask

// ABORT WHILE AN ABORT UNWINDS
// The first abort drops three queued jobs whose job-end records wait for room in the held
// result stream. A second abort during the unwinding has no effect and does not restart the
// holdoff, so the next job's first shot comes by the end event of the shot the first abort
// let finish plus REP_DELAY, well before the second abort plus REP_DELAY.
task automatic test_meet_abort_unwinding();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  logic [31:0] status;
  logic [1:0] resp;
  longint end_event;
  longint second_abort;
  int shots_before;
  value = default_cal();
  value.rep_delay = 1500;
  value.settle = 1500;
  setup(value);
  clear_errors();
  fill_result_fifo(60, 20);
  job = rb_job(205, 8'h0F, 1, 1, 1);
  stage(job);
  for (int i = 0; i < 3; i++) begin
    job.job_id  = 205 + i;
    job.seed_lo = rb_job(205 + i, 8'h0F, 1, 1, 1).seed_lo;
    job.seed_hi = rb_job(205 + i, 8'h0F, 1, 1, 1).seed_hi;
    u_axil.write_ok(REG_JOB_SEED_LO, job.seed_lo);
    u_axil.write_ok(REG_JOB_SEED_HI, job.seed_hi);
    push_staged(job, RESP_OKAY);
  end
  check(u_sb.state == 1, "the running shot ended before the abort");
  abort();
  `JRB_WAIT_FOR(u_sb.state == 0, 20000)
  end_event = u_sb.last_end;
  check(end_event > abort_cycle, $sformatf(
        "end event of the finishing shot in cycle %0d, abort in %0d", end_event, abort_cycle));
  shots_before = u_sb.shots_seen;
  job = rb_job(208, 8'h0F, 1, 1, 1);
  stage(job);

  // second abort while the dropped jobs wait
  while (cycle < end_event + 300) @(posedge clk);
  u_axil.read_ok(REG_STATUS, status);
  check(status[STATUS_ABORTING] == 1, $sformatf("STATUS 0x%0h, expected ABORTING", status));
  u_axil.write(REG_CTRL, 32'h2, 4'h1, resp);
  check(resp === RESP_OKAY, $sformatf("second ABORT answered %0d", resp));
  second_abort = u_axil.b_cycle;
  push_only(job, RESP_OKAY);
  while (cycle < end_event + 500) @(posedge clk);
  u_res.hold_low = 0;

  `JRB_WAIT_FOR(u_sb.shots_seen > shots_before, 5000)
  $display("[%0d] first shot after the aborts %0d cycles after the end event, second abort %0d after it",
           cycle, u_sb.shot_start_cycle - end_event, second_abort - end_event);
  check(u_sb.shot_start_cycle < second_abort + longint'(value.rep_delay), $sformatf(
        "first shot in cycle %0d, the holdoff was restarted by the second abort in %0d",
        u_sb.shot_start_cycle, second_abort));
  check(u_sb.shot_start_cycle == end_event + longint'(value.rep_delay), $sformatf(
        "first shot in cycle %0d, end event %0d plus REP_DELAY is %0d", u_sb.shot_start_cycle,
        end_event, end_event + longint'(value.rep_delay)));
  wait_done(50000);
  u_axil.read_ok(REG_ERR, status);
  check((status & ~(32'h1 << ERR_MISSED)) == 0, $sformatf("ERR 0x%0h after the aborts", status));
endtask

// COUNTER AND ERR BIT
// An abort in window beat 6 spoils the readout, and one read per pass, aimed k cycles after
// the abort, samples MISSED_READOUTS or ERR. The counter is read through an input register,
// so a read whose AR comes in the cycle the counter changes already sees the new count, and
// ERR.MISSED, set two cycles after the counter changes, is first seen by a read one cycle
// later.
task automatic test_meet_counter_lag();
  /*verilator no_inline_task*/
  cal_t value;
  job_desc_t job;
  logic [31:0] data;
  logic [31:0] missed_before;
  logic [1:0] resp;
  int first_seen[2];
  value = default_cal();
  value.ro_delay = 16;
  setup(value);
  clear_errors();
  first_seen = '{-1, -1};
  for (int target = 0; target < 2; target++)
  for (int k = 1; k <= 24; k++) begin
    string label = $sformatf("%s read %0d cycles after the abort",
                             target == 0 ? "MISSED_READOUTS" : "ERR", k);
    bit seen;
    u_axil.read_ok(REG_MISSED_READOUTS, missed_before);
    job = rb_job(600 + 24 * target + k, 8'h01, 1, 1, 1);
    push(job);
    `JRB_WAIT_FOR(u_plant.win_open, 20000)
    abort_in_window(6, label);
    repeat (k - 1) @(negedge clk);
    u_axil.read_timed(target == 0 ? REG_MISSED_READOUTS : REG_ERR, data, resp);
    check(resp === RESP_OKAY && u_axil.ar_cycle == abort_cycle + k, $sformatf(
          "%s: AR in cycle %0d, abort in %0d, answered %0d", label, u_axil.ar_cycle, abort_cycle,
          resp));
    seen = target == 0 ? data == missed_before + 1 : data[ERR_MISSED];
    if (target == 0)
      check(data == missed_before || data == missed_before + 1, $sformatf(
            "%s: MISSED_READOUTS %0d, %0d before the abort", label, data, missed_before));
    if (seen && first_seen[target] < 0) first_seen[target] = k;
    check(!(first_seen[target] >= 0 && !seen), $sformatf(
          "%s: not seen, though a read %0d cycles after the abort saw it", label,
          first_seen[target]));
    wait_done(20000);
    check_missed(missed_before, 1, label);
    u_axil.write_ok(REG_ERR, 32'hFFFF_FFFF);
  end
  $display("[%0d] the missed readout is first seen %0d cycles after the abort in the counter and %0d in ERR",
           cycle, first_seen[0], first_seen[1]);
  check(first_seen[0] > 0 && first_seen[1] > 0, "the sweep did not reach the counter or ERR change");
  check(first_seen[1] - first_seen[0] == 1, $sformatf(
        "ERR.MISSED first seen %0d cycles after the counter change, expected 1",
        first_seen[1] - first_seen[0]));
endtask

// ABORT AROUND A SHOT'S FIRST BEAT
// With the AWG and result streams ready the second shot of a job starts exactly REP_DELAY
// after the first one's window closed. An abort taking effect in that cycle lets the shot
// start and finish, and one a cycle or two earlier starts no shot at all.
task automatic test_meet_abort_first_beat();
  /*verilator no_inline_task*/
  job_desc_t job;
  longint start;
  int base;
  u_sb.exact_start = 1;
  u_sb.expect_survival = 1;
  setup(default_cal());
  clear_errors();
  for (int delta = -2; delta <= 2; delta++) begin
    string label = $sformatf("abort %0d cycles after the second shot's first beat", delta);
    job = rb_job(620 + delta + 2, 8'hFF, 1, 1, 3);
    job.len[0] = 3;
    base = u_sb.shots_seen;
    push(job);
    `JRB_WAIT_FOR(u_sb.shots_seen == base + 1 && u_sb.state == 0 && u_sb.last_end > 0 &&
                  u_sb.last_end >= u_sb.shot_start_cycle, 20000)
    start = u_sb.last_end + longint'(cal.rep_delay);
    abort_at(start + delta, label);
    wait_done(20000);
    check(u_sb.shots_seen == base + (delta >= 0 ? 2 : 1), $sformatf(
          "%s: %0d shots, expected %0d", label, u_sb.shots_seen - base, delta >= 0 ? 2 : 1));
    if (delta >= 0)
      check(u_sb.shot_start_cycle == start, $sformatf(
            "%s: second shot in cycle %0d, expected %0d", label, u_sb.shot_start_cycle, start));
    check_idle(label);
  end
endtask
