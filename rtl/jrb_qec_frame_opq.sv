// Op queue of the frame unit with its intake stage and the heads of its two read pointers.
module jrb_qec_frame_opq
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned DEPTH = OPQ_DEPTH,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic [ROUND_W-1:0] round_next,

    // INPUT STREAM
    input  logic            s_valid,
    output logic            s_ready,
    input  logic [OP_W-1:0] s_data,

    // ERRORS, one cycle after the op's own intake cycle
    output logic err_bad_op,
    output logic err_late,
    output logic err_stamp,

    // FORWARD POINTER
    output logic     fwd_valid,
    output op_t      fwd_op,
    output logic     fwd_late,
    output opclass_e fwd_class,
    input  logic     fwd_advance,

    // FRAME POINTER
    output logic                     frm_valid,
    output logic     [  ROUND_W-1:0] frm_stamp,
    output logic     [OP_CODE_W-1:0] frm_code,
    output logic                     frm_late,
    output opclass_e                 frm_class,
    output logic     [       NQ-1:0] frm_select_a,  // one-hot qubit a
    output logic     [       NQ-1:0] frm_select_b,  // one-hot qubit b
    output logic                     frm_at_fwd,    // both pointers on one entry
    input  logic                     frm_advance,
    input  logic                     frm_ahead,     // one entry past a rotation not yet forwarded

    // LEVELS
    output logic             intake_busy,
    output logic [PTR_W-1:0] level
);

  typedef struct packed {
    op_t      op;       // stamp field holds the effective stamp
    logic     late;
    opclass_e opclass;
  } entry_t;

  typedef struct packed {
    logic [OP_W-ROUND_W-1:0] fields;   // op above the stamp
    logic                    late;
    opclass_e                opclass;
  } body_t;

  // INTAKE REGISTER
  logic                   in_valid;
  op_t                    in_op;
  logic     [ROUND_W-1:0] in_round;  // round counter at the handshake
  logic                   in_late_own;  // own stamp before the round counter

  logic                   prev_valid;
  logic     [ROUND_W-1:0] prev_stamp;

  // QUEUE
  // Stamps and op bodies are stored apart, as two register arrays each under the flow's
  // memory inference limit.
  logic     [ROUND_W-1:0] mem_stamp                                          [DEPTH];
  body_t                  mem_body                                           [DEPTH];
  logic     [  PTR_W-1:0] wr_ptr;
  logic     [  PTR_W-1:0] fwd_ptr;
  logic     [  PTR_W-1:0] frm_ptr;
  logic     [  PTR_W-1:0] tail;
  logic     [  PTR_W-1:0] count;
  logic     [    PTR_W:0] occupied;
  logic                   in_open;  // input ready, before the reset gate

  // STAGE ONE
  opclass_e               in_class;
  logic                   in_bad;
  logic                   in_reordered;
  logic                   in_late;
  logic                   write;
  entry_t                 wdata;

  // HEADS
  entry_t                 fwd_head;
  entry_t                 frm_head;
  entry_t                 fwd_pick;
  entry_t                 frm_pick;
  logic     [  PTR_W-1:0] fwd_ptr_inc;
  logic     [  PTR_W-1:0] frm_ptr_inc;

  // LEVELS
  assign tail = frm_ahead ? fwd_ptr : frm_ptr;
  assign count = wr_ptr - tail;
  assign occupied = {1'b0, count} + (PTR_W + 1)'(in_valid);
  assign in_open = !clear && (occupied < (PTR_W + 1)'(DEPTH));
  assign s_ready = rst_n && in_open;
  assign level = count + PTR_W'(in_valid && !in_bad);
  assign intake_busy = in_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_op <= '0;
      in_round <= '0;
      in_late_own <= 1'b0;
    end else begin
      in_valid <= s_valid && in_open;
      if (s_valid && in_open) begin
        in_op <= op_t'(s_data);
        in_round <= round_next;
        in_late_own <= round_before(s_data[ROUND_W-1:0], round_next);
      end
    end
  end

  // CLASS AND EFFECTIVE STAMP
  // The op's own lateness is found at the handshake. A previous stamp that the rounds have
  // passed no longer binds, so a reordered op is never late.
  always_comb begin
    in_class = qec_op_class(in_op.code);
    in_bad = (in_class == OPCLASS_BAD) ||
        ((in_class == OPCLASS_CLIFFORD2) && (in_op.qubit_a == in_op.qubit_b));
    in_reordered = prev_valid && !round_before(prev_stamp, in_round) &&
        round_before(in_op.stamp, prev_stamp);
    in_late = !in_reordered && in_late_own;
    write = in_valid && !in_bad && !clear;

    wdata = '{op: in_op, late: in_late, opclass: in_class};
    if (in_reordered) wdata.op.stamp = prev_stamp;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_bad_op <= 1'b0;
      err_late   <= 1'b0;
      err_stamp  <= 1'b0;
    end else begin
      err_bad_op <= in_valid && in_bad;
      err_late   <= in_valid && !in_bad && in_late;
      err_stamp  <= in_valid && !in_bad && in_reordered;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prev_valid <= 1'b0;
      prev_stamp <= '0;
    end else if (write) begin
      prev_valid <= 1'b1;
      prev_stamp <= wdata.op.stamp;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (write) begin
      mem_stamp[wr_ptr[IDX_W-1:0]] <= wdata.op.stamp;
      mem_body[wr_ptr[IDX_W-1:0]] <= '{
          fields: wdata.op[OP_W-1:ROUND_W],
          late: wdata.late,
          opclass: wdata.opclass
      };
    end
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr  <= '0;
      fwd_ptr <= '0;
      frm_ptr <= '0;
    end else begin
      wr_ptr  <= wr_ptr + PTR_W'(write);
      fwd_ptr <= fwd_ptr + PTR_W'(fwd_advance);
      frm_ptr <= frm_ptr + PTR_W'(frm_advance);
    end
  end

  assign fwd_valid  = fwd_ptr != wr_ptr;
  assign frm_valid  = frm_ptr != wr_ptr;
  assign frm_at_fwd = frm_ptr == fwd_ptr;

  // HEAD PREFETCH
  // Each head register holds the entry at its pointer. The entry after it is read from the
  // registered pointer in parallel with the advance decision, and an entry written in the
  // same cycle is taken from the write data.
  body_t  fwd_body;
  body_t  frm_body;
  entry_t fwd_stored;
  entry_t frm_stored;

  assign fwd_ptr_inc = fwd_ptr + PTR_W'(1);
  assign frm_ptr_inc = frm_ptr + PTR_W'(1);

  assign fwd_body = mem_body[fwd_ptr_inc[IDX_W-1:0]];
  assign frm_body = mem_body[frm_ptr_inc[IDX_W-1:0]];
  assign fwd_stored = '{
          op: {fwd_body.fields, mem_stamp[fwd_ptr_inc[IDX_W-1:0]]},
          late: fwd_body.late,
          opclass: fwd_body.opclass
      };
  assign frm_stored = '{
          op: {frm_body.fields, mem_stamp[frm_ptr_inc[IDX_W-1:0]]},
          late: frm_body.late,
          opclass: frm_body.opclass
      };

  assign fwd_pick = (fwd_ptr_inc == wr_ptr) ? wdata : fwd_stored;
  assign frm_pick = (frm_ptr_inc == wr_ptr) ? wdata : frm_stored;

  function automatic logic [NQ-1:0] one_hot(input logic [QUBIT_W-1:0] qubit);
    return NQ'(1) << qubit;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_head <= '0;
      frm_head <= '0;
      frm_select_a <= '0;
      frm_select_b <= '0;
    end else begin
      if (fwd_advance) fwd_head <= fwd_pick;
      else if (!fwd_valid) fwd_head <= wdata;

      if (frm_advance) begin
        frm_head <= frm_pick;
        frm_select_a <= one_hot(frm_pick.op.qubit_a);
        frm_select_b <= one_hot(frm_pick.op.qubit_b);
      end else if (!frm_valid) begin
        frm_head <= wdata;
        frm_select_a <= one_hot(wdata.op.qubit_a);
        frm_select_b <= one_hot(wdata.op.qubit_b);
      end
    end
  end

  assign fwd_op = fwd_head.op;
  assign fwd_late = fwd_head.late;
  assign fwd_class = fwd_head.opclass;
  assign frm_stamp = frm_head.op.stamp;
  assign frm_code = frm_head.op.code;
  assign frm_late = frm_head.late;
  assign frm_class = frm_head.opclass;

endmodule
