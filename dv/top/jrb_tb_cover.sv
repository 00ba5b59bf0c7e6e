module jrb_tb_cover
  import jrb_tb_pkg::*;
  import jrb_model_dpi::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        awg_tvalid,
    input logic        awg_tready,
    input logic [63:0] awg_tdata,
    input logic        awg_tuser,
    input logic        awg_tlast,
    input logic        res_tvalid,
    input logic        res_tready,
    input logic [63:0] res_tdata,
    input logic        res_tlast,
    input logic        axil_bvalid,
    input logic        axil_bready,
    input logic [ 1:0] axil_bresp,
    input logic        axil_arvalid,
    input logic        axil_arready,
    input logic [15:0] axil_araddr,
    input logic        axil_rvalid,
    input logic        axil_rready,
    input logic [31:0] axil_rdata,
    input logic [ 1:0] axil_rresp
);

  localparam logic [2:0] OP_X180 = 3'd3;

  int hits[POINTS];  // rising edges on which each point held

  // PORT STATE
  bit awg_in_shot;  // a shot packet has beats accepted and has not ended
  logic [15:0] read_address;
  bit refused;  // an access was refused since the last ERR read
  logic [63:0] record_head;
  int record_beats;  // beats of the open record accepted so far
  int resets_seen;

  // TESTBENCH KNOWLEDGE
  // The scoreboard changes on rising edges, so it is read on falling edges, and each flag below
  // then holds for exactly the next rising edge.
  int shots_noted;
  bit meas_noted;
  int shot_mode;
  int shot_length;
  bit shot_ilv_identity;
  logic [3:0] pair_enabled;
  logic [2:0] pair_first[4];
  logic [2:0] pair_second[4];
  bit previous_valid;
  bit previous_last;
  int previous_mode;
  longint previous_start;
  int resets_noted;
  bit job_open;
  int open_mode;
  logic [POINTS-1:0] noted;

  initial begin
    foreach (hits[i]) hits[i] = 0;
    awg_in_shot = 0;
    read_address = '0;
    refused = 0;
    record_head = '0;
    record_beats = 0;
    resets_seen = 0;
    shots_noted = 0;
    meas_noted = 1;
    shot_mode = 0;
    shot_length = 0;
    shot_ilv_identity = 0;
    pair_enabled = '0;
    foreach (pair_first[p]) begin
      pair_first[p]  = '0;
      pair_second[p] = '0;
    end
    previous_valid = 0;
    previous_last = 0;
    previous_mode = 0;
    previous_start = 0;
    resets_noted = 0;
    job_open = 0;
    open_mode = 0;
    noted = '0;
  end

  function automatic int unsigned qubit_of(input int unsigned qmap, input int group);
    return (qmap >> (3 * group)) & 7;
  endfunction

  // One shot of the scoreboard, with its job as pushed.
  function automatic void note_shot();
    job_desc_t desc;
    chandle model;
    bit first;
    desc  = tb.u_sb.current.desc;
    model = tb.u_sb.current.model;
    first = jrb_job_shots_started(model) == 1;
    if (first && previous_valid && previous_last && tb.u_sb.current.push_cycle < previous_start)
      noted[CP_B2B+4*previous_mode+int'(desc.mode)] = 1;
    shot_mode = int'(desc.mode);
    shot_length = jrb_shot_length(model);
    shot_ilv_identity = desc.ilv_en && desc.ilv_idx == 0;
    pair_enabled = '0;
    if (desc.mode == MODE_RB2 || desc.mode == MODE_ASSIGN2)
      for (int p = 0; p < 4; p++) begin
        pair_enabled[p] = desc.mask[p];
        pair_first[p]   = 3'(qubit_of(desc.qmap, 2 * p));
        pair_second[p]  = 3'(qubit_of(desc.qmap, 2 * p + 1));
      end
    previous_valid = 1;
    previous_last = tb.u_sb.current_done;
    previous_mode = shot_mode;
    previous_start = tb.u_sb.shot_start_cycle;
    meas_noted = 0;
  endfunction

  function automatic void note_meas();
    meas_noted = 1;
    if (shot_mode == MODE_RB1 && shot_length == 1) noted[CP_RB1_LEN_1] = 1;
    if (shot_mode == MODE_RB1 && shot_length == 4096) noted[CP_RB1_LEN_4096] = 1;
    if (shot_mode == MODE_RB2 && shot_length == 1) noted[CP_RB2_LEN_1] = 1;
    if (shot_mode == MODE_RB2 && shot_length == 4096) noted[CP_RB2_LEN_4096] = 1;
    if (shot_mode == MODE_RB1 && shot_ilv_identity) noted[CP_RB1_ILV_IDENTITY] = 1;
    if (shot_mode == MODE_RB2 && shot_ilv_identity) noted[CP_RB2_ILV_IDENTITY] = 1;
  endfunction

  // A job has started shots and has not ended: a shot is in flight, or the head of the job
  // list has started shots.
  function automatic void note_open();
    job_open = 0;
    if (int'(tb.u_sb.state) != 0) begin
      job_open  = 1;
      open_mode = int'(tb.u_sb.current.desc.mode);
    end else if (tb.u_sb.jobs.size() > 0) begin
      if (jrb_job_shots_started(tb.u_sb.jobs[0].model) > 0) begin
        job_open  = 1;
        open_mode = int'(tb.u_sb.jobs[0].desc.mode);
      end
    end
  endfunction

  always @(negedge clk) begin
    noted = '0;
    if (resets_seen != resets_noted) begin
      resets_noted   = resets_seen;
      previous_valid = 0;
    end
    if (tb.u_sb.shots_seen != shots_noted) begin
      shots_noted = tb.u_sb.shots_seen;
      note_shot();
    end
    if (!meas_noted && int'(tb.u_sb.state) == 2) note_meas();
    note_open();
  end

  // PORT EVENTS
  logic awg_handshake;
  logic reset_beat;
  logic x180_first_only;
  logic x180_second_only;
  logic record_end;
  logic [63:0] head;
  logic err_read;
  logic status_read;
  logic [POINTS-1:0] seen;

  always_comb begin
    awg_handshake = awg_tvalid && awg_tready;
    reset_beat = awg_handshake && awg_tlast && !awg_tuser && !awg_in_shot;
    x180_first_only = 0;
    x180_second_only = 0;
    for (int p = 0; p < 4; p++) begin
      logic first_x180;
      logic second_x180;
      first_x180  = awg_tdata[8*pair_first[p]+:3] == OP_X180;
      second_x180 = awg_tdata[8*pair_second[p]+:3] == OP_X180;
      if (pair_enabled[p] && first_x180 && !second_x180) x180_first_only = 1;
      if (pair_enabled[p] && second_x180 && !first_x180) x180_second_only = 1;
    end

    record_end = res_tvalid && res_tready && res_tlast;
    head = record_beats == 0 ? res_tdata : record_head;
    err_read = axil_rvalid && axil_rready && axil_rresp == RESP_OKAY &&
        read_address[15:2] == REG_ERR[15:2];
    status_read = axil_rvalid && axil_rready && axil_rresp == RESP_OKAY &&
        read_address[15:2] == REG_STATUS[15:2];

    seen = noted;
    for (int m = 0; m < 4; m++) seen[CP_RESET_MID+m] = !rst_n && job_open && open_mode == m;
    for (int b = 0; b < 5; b++)
    seen[CP_REFUSE_DESC+b] = err_read && refused && axil_rdata[4:0] == 5'(1 << b);
    seen[CP_REFUSE_OVERFLOW_DESC] = err_read && refused && axil_rdata[4:0] == 5'b00011;
    seen[CP_JOB_QUEUE_FULL] = status_read && axil_rdata[3:1] == 3'd4;
    seen[CP_REC_BLOCK] = record_end && head[63:60] == 4'd1 && !head[48];
    seen[CP_REC_BLOCK_ABORTED] = record_end && head[63:60] == 4'd1 && head[48];
    seen[CP_REC_ASSIGN1] = record_end && head[63:60] == 4'd2 && !head[48] && record_beats == 2;
    seen[CP_REC_ASSIGN2] = record_end && head[63:60] == 4'd2 && !head[48] && record_beats == 6;
    seen[CP_REC_ASSIGN_ABORTED] = record_end && head[63:60] == 4'd2 && head[48];
    seen[CP_REC_JOBEND_DONE] = record_end && head[63:60] == 4'd3 && head[51:48] == 4'd0;
    seen[CP_REC_JOBEND_ABORTED] = record_end && head[63:60] == 4'd3 && head[51:48] == 4'd1 &&
        head[31:0] != 0;
    seen[CP_REC_JOBEND_DROPPED] = record_end && head[63:60] == 4'd3 && head[51:48] == 4'd1 &&
        head[31:0] == 0;
    seen[CP_RESET_X180_FIRST] = reset_beat && x180_first_only;
    seen[CP_RESET_X180_SECOND] = reset_beat && x180_second_only;
    if (!rst_n) begin
      seen[CP_RESET_MID-1:0] = '0;
      seen[POINTS-1:CP_RESET_MID+4] = '0;
    end
  end

  always @(posedge clk) begin
    foreach (hits[i]) if (seen[i]) hits[i]++;
    if (!rst_n) begin
      resets_seen++;
      awg_in_shot  = 0;
      refused      = 0;
      record_beats = 0;
    end else begin
      if (awg_handshake && awg_tuser) awg_in_shot = 1;
      if (awg_handshake && awg_tlast) awg_in_shot = 0;
      if (axil_arvalid && axil_arready) read_address = axil_araddr;
      if (axil_bvalid && axil_bready && axil_bresp == RESP_SLVERR) refused = 1;
      if (axil_rvalid && axil_rready && axil_rresp == RESP_SLVERR) refused = 1;
      if (err_read) refused = 0;
      if (res_tvalid && res_tready) begin
        if (record_beats == 0) record_head = res_tdata;
        record_beats = res_tlast ? 0 : record_beats + 1;
      end
    end
  end

  // Names of the points hit, for the log
  final begin
    string names;
    int count;
    string labels[POINTS];
    labels = '{
        "cp_rb1_len_1",
        "cp_rb1_len_4096",
        "cp_rb2_len_1",
        "cp_rb2_len_4096",
        "cp_rb1_ilv_identity",
        "cp_rb2_ilv_identity",
        "cp_reset_mid_rb1",
        "cp_reset_mid_rb2",
        "cp_reset_mid_assign1",
        "cp_reset_mid_assign2",
        "cp_b2b_rb1_rb1",
        "cp_b2b_rb1_rb2",
        "cp_b2b_rb1_assign1",
        "cp_b2b_rb1_assign2",
        "cp_b2b_rb2_rb1",
        "cp_b2b_rb2_rb2",
        "cp_b2b_rb2_assign1",
        "cp_b2b_rb2_assign2",
        "cp_b2b_assign1_rb1",
        "cp_b2b_assign1_rb2",
        "cp_b2b_assign1_assign1",
        "cp_b2b_assign1_assign2",
        "cp_b2b_assign2_rb1",
        "cp_b2b_assign2_rb2",
        "cp_b2b_assign2_assign1",
        "cp_b2b_assign2_assign2",
        "cp_refuse_desc",
        "cp_refuse_overflow",
        "cp_refuse_busy",
        "cp_refuse_range",
        "cp_refuse_addr",
        "cp_refuse_overflow_desc",
        "cp_job_queue_full",
        "cp_rec_block",
        "cp_rec_block_aborted",
        "cp_rec_assign1",
        "cp_rec_assign2",
        "cp_rec_assign_aborted",
        "cp_rec_jobend_done",
        "cp_rec_jobend_aborted",
        "cp_rec_jobend_dropped",
        "cp_reset_x180_pair_first",
        "cp_reset_x180_pair_second"
    };
    names = "";
    count = 0;
    foreach (hits[i])
    if (hits[i] > 0) begin
      names = {names, " ", labels[i]};
      count++;
    end
    $display("testbench cover points: %0d of %0d hit:%s", count, POINTS, names);
  end

  // COVER POINTS
  // Shots played to their MEAS beat, as the testbench pushed them
  cp_rb1_len_1 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_RB1_LEN_1]);
  cp_rb1_len_4096 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_RB1_LEN_4096]);
  cp_rb2_len_1 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_RB2_LEN_1]);
  cp_rb2_len_4096 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_RB2_LEN_4096]);
  cp_rb1_ilv_identity :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_RB1_ILV_IDENTITY]);
  cp_rb2_ilv_identity :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_RB2_ILV_IDENTITY]);

  // Reset in the first cycle it is low, with a job of the mode open
  cp_reset_mid_rb1 :
  cover property (@(posedge clk) seen[CP_RESET_MID+MODE_RB1]);
  cp_reset_mid_rb2 :
  cover property (@(posedge clk) seen[CP_RESET_MID+MODE_RB2]);
  cp_reset_mid_assign1 :
  cover property (@(posedge clk) seen[CP_RESET_MID+MODE_ASSIGN1]);
  cp_reset_mid_assign2 :
  cover property (@(posedge clk) seen[CP_RESET_MID+MODE_ASSIGN2]);

  // First shot of a job that was queued before the last shot of the job ahead started
  cp_b2b_rb1_rb1 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_RB1+MODE_RB1]);
  cp_b2b_rb1_rb2 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_RB1+MODE_RB2]);
  cp_b2b_rb1_assign1 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_RB1+MODE_ASSIGN1]);
  cp_b2b_rb1_assign2 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_RB1+MODE_ASSIGN2]);
  cp_b2b_rb2_rb1 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_RB2+MODE_RB1]);
  cp_b2b_rb2_rb2 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_RB2+MODE_RB2]);
  cp_b2b_rb2_assign1 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_RB2+MODE_ASSIGN1]);
  cp_b2b_rb2_assign2 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_RB2+MODE_ASSIGN2]);
  cp_b2b_assign1_rb1 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_ASSIGN1+MODE_RB1]);
  cp_b2b_assign1_rb2 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_ASSIGN1+MODE_RB2]);
  cp_b2b_assign1_assign1 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_ASSIGN1+MODE_ASSIGN1]);
  cp_b2b_assign1_assign2 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_ASSIGN1+MODE_ASSIGN2]);
  cp_b2b_assign2_rb1 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_ASSIGN2+MODE_RB1]);
  cp_b2b_assign2_rb2 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_ASSIGN2+MODE_RB2]);
  cp_b2b_assign2_assign1 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_ASSIGN2+MODE_ASSIGN1]);
  cp_b2b_assign2_assign2 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_B2B+4*MODE_ASSIGN2+MODE_ASSIGN2]);

  // ERR read after a refused access, showing one reason
  cp_refuse_desc :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REFUSE_DESC+ERR_DESC]);
  cp_refuse_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REFUSE_DESC+ERR_OVERFLOW]);
  cp_refuse_busy :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REFUSE_DESC+ERR_BUSY]);
  cp_refuse_range :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REFUSE_DESC+ERR_RANGE]);
  cp_refuse_addr :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REFUSE_DESC+ERR_ADDR]);
  cp_refuse_overflow_desc :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REFUSE_OVERFLOW_DESC]);
  cp_job_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_JOB_QUEUE_FULL]);

  // Last beat of each record type
  cp_rec_block :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REC_BLOCK]);
  cp_rec_block_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REC_BLOCK_ABORTED]);
  cp_rec_assign1 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REC_ASSIGN1]);
  cp_rec_assign2 :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REC_ASSIGN2]);
  cp_rec_assign_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REC_ASSIGN_ABORTED]);
  cp_rec_jobend_done :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REC_JOBEND_DONE]);
  cp_rec_jobend_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REC_JOBEND_ABORTED]);
  cp_rec_jobend_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_REC_JOBEND_DROPPED]);

  // Reset beat with an X180 on one qubit of an enabled pair and not on the other
  cp_reset_x180_pair_first :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_RESET_X180_FIRST]);
  cp_reset_x180_pair_second :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_RESET_X180_SECOND]);

endmodule
