// Syndrome stream front end: round counter, stream state and one record a round to each decoder.
module jrb_qec_front
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned D = 5,
    localparam int unsigned S = (D * D - 1) / 2
) (
    input logic clk,
    input logic rst_n,

    // SYNDROME STREAM
    input  logic                  s_axis_syn_tvalid,
    output logic                  s_axis_syn_tready,
    input  logic [       2*S-1:0] s_axis_syn_tdata,
    input  logic [SYN_USER_W-1:0] s_axis_syn_tuser,

    jrb_qec_layer_if.front layer_x,
    jrb_qec_layer_if.front layer_z,
    jrb_qec_ctl_if.front   ctl
);


  typedef struct packed {
    logic [ROUND_W-1:0] round;
    logic               layer;
    logic [S-1:0]       defects;
    logic               first;
    logic               perfect;
    logic               close_prev;
    logic               close;
  } record_t;

  // BEAT FIELDS
  logic             beat_first;
  logic             beat_final;
  logic             beat_perfect;
  logic [NTYPE-1:0] beat_valid;
  logic [    S-1:0] beat_outcomes[NTYPE];

  assign beat_first            = s_axis_syn_tuser[SYN_FIRST];
  assign beat_final            = s_axis_syn_tuser[SYN_FINAL];
  assign beat_perfect          = s_axis_syn_tuser[SYN_PERFECT];
  assign beat_valid[TYPE_X]    = s_axis_syn_tuser[SYN_X_VALID];
  assign beat_valid[TYPE_Z]    = s_axis_syn_tuser[SYN_Z_VALID];
  assign beat_outcomes[TYPE_X] = s_axis_syn_tdata[S-1:0];
  assign beat_outcomes[TYPE_Z] = s_axis_syn_tdata[2*S-1:S];

  // HANDSHAKE
  // A beat is taken only while both decoders can take a record. The record of
  // the beat before may still sit in the output registers then, so one record
  // can wait there behind a full ring.
  logic [NTYPE-1:0] rec_valid;
  logic [NTYPE-1:0] rec_ready;
  logic             accept;

  assign rec_ready[TYPE_X] = layer_x.ready;
  assign rec_ready[TYPE_Z] = layer_z.ready;

  assign s_axis_syn_tready = rst_n && !ctl.clear && &rec_ready;
  assign accept            = s_axis_syn_tvalid && s_axis_syn_tready;

  // ROUND COUNTER
  logic [ROUND_W-1:0] round_q;

  always_ff @(posedge clk) begin
    if (!rst_n) round_q <= '0;
    else if (accept) round_q <= round_q + 1'b1;
  end

  assign ctl.round_next     = round_q;
  assign ctl.round_accepted = accept;

  // STREAM STATE
  logic open_q;
  logic in_stream;
  logic closes;  // a FINAL inside a stream
  logic closes_prev;  // a FIRST inside a stream

  assign in_stream   = beat_first || open_q;
  assign closes      = in_stream && beat_final;
  assign closes_prev = beat_first && open_q;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.clear) open_q <= 1'b0;
    else if (accept && in_stream) open_q <= !beat_final;
  end

  assign ctl.stream_open   = open_q;

  // STREAM ERRORS
  assign ctl.err_no_stream = accept && !in_stream;
  assign ctl.err_perfect   = accept && beat_perfect && !beat_final;
  assign ctl.err_first     = accept && closes_prev;

  // LAYERS
  // The reference beat of a random type gives no layer and marks the type's
  // next layer first.
  logic    [    S-1:0] prev_q       [NTYPE];
  logic    [NTYPE-1:0] ref_wait_q;
  logic    [NTYPE-1:0] first_next_q;
  record_t             rec_q        [NTYPE];
  record_t             rec_new      [NTYPE];
  logic    [NTYPE-1:0] take;
  logic    [NTYPE-1:0] ref_wait;
  logic    [NTYPE-1:0] first_next;
  logic    [    S-1:0] prev         [NTYPE];

  for (genvar t = 0; t < NTYPE; t++) begin : g_type
    logic [DEFECTS_ADD_W-1:0] defects_add_q;

    assign prev[t]       = beat_first ? '0 : prev_q[t];
    assign ref_wait[t]   = beat_first ? ctl.random_first[t] : ref_wait_q[t];
    assign first_next[t] = beat_first ? 1'b0 : first_next_q[t];
    assign take[t]       = in_stream && beat_valid[t];

    always_comb begin
      rec_new[t]            = '0;
      rec_new[t].round      = round_q;
      rec_new[t].layer      = take[t] && !ref_wait[t];
      rec_new[t].close_prev = closes_prev;
      rec_new[t].close      = closes;
      if (rec_new[t].layer) begin
        rec_new[t].defects = beat_outcomes[t] ^ prev[t];
        rec_new[t].first   = first_next[t];
        rec_new[t].perfect = beat_final && beat_perfect;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || ctl.clear) begin
        ref_wait_q[t]   <= 1'b0;
        first_next_q[t] <= 1'b0;
      end else if (accept && in_stream) begin
        ref_wait_q[t]   <= ref_wait[t] && !take[t];
        first_next_q[t] <= take[t] ? ref_wait[t] : first_next[t];
      end
    end

    always_ff @(posedge clk) begin
      if (accept && in_stream) prev_q[t] <= take[t] ? beat_outcomes[t] : prev[t];
    end

    // RECORD REGISTER
    always_ff @(posedge clk) begin
      if (!rst_n || ctl.clear) rec_valid[t] <= 1'b0;
      else if (accept) rec_valid[t] <= 1'b1;
      else if (rec_ready[t]) rec_valid[t] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (accept) rec_q[t] <= rec_new[t];
    end

    // DETECTION EVENTS
    always_ff @(posedge clk) begin
      if (!rst_n || !accept || !rec_new[t].layer) defects_add_q <= '0;
      else defects_add_q <= DEFECTS_ADD_W'($countones(rec_new[t].defects));
    end

    if (t == TYPE_X) begin : g_x
      assign ctl.defects_add_x = defects_add_q;
    end else begin : g_z
      assign ctl.defects_add_z = defects_add_q;
    end

    // STALLS
    assign ctl.stall[t] = rst_n && s_axis_syn_tvalid && !rec_ready[t];
  end

  // STREAM CLOSES
  // A FIRST inside a stream closes it at the round before, so a beat that
  // also has FINAL reports only its own, later close.
  always_ff @(posedge clk) begin
    if (!rst_n) ctl.stream_close <= 1'b0;
    else ctl.stream_close <= accept && (closes || closes_prev);
  end

  always_ff @(posedge clk) begin
    if (accept) ctl.close_round <= closes ? round_q + 1'b1 : round_q;
  end

  // DECODER RECORDS
  assign layer_x.valid      = rec_valid[TYPE_X];
  assign layer_x.round      = rec_q[TYPE_X].round;
  assign layer_x.layer      = rec_q[TYPE_X].layer;
  assign layer_x.defects    = rec_q[TYPE_X].defects;
  assign layer_x.first      = rec_q[TYPE_X].first;
  assign layer_x.perfect    = rec_q[TYPE_X].perfect;
  assign layer_x.close_prev = rec_q[TYPE_X].close_prev;
  assign layer_x.close      = rec_q[TYPE_X].close;

  assign layer_z.valid      = rec_valid[TYPE_Z];
  assign layer_z.round      = rec_q[TYPE_Z].round;
  assign layer_z.layer      = rec_q[TYPE_Z].layer;
  assign layer_z.defects    = rec_q[TYPE_Z].defects;
  assign layer_z.first      = rec_q[TYPE_Z].first;
  assign layer_z.perfect    = rec_q[TYPE_Z].perfect;
  assign layer_z.close_prev = rec_q[TYPE_Z].close_prev;
  assign layer_z.close      = rec_q[TYPE_Z].close;

endmodule
