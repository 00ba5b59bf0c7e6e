// Pauli frame unit: forwards the op stream and keeps the frame in round order with corrections.
module jrb_qec_frame
  import jrb_qec_pkg::*;
#(
    parameter int unsigned D         = 5,
    parameter int unsigned OPQ_SLOTS = OPQ_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // OPS IN
    input  logic            s_axis_op_tvalid,
    output logic            s_axis_op_tready,
    input  logic [OP_W-1:0] s_axis_op_tdata,

    // OPS OUT
    output logic                 m_axis_op_tvalid,
    input  logic                 m_axis_op_tready,
    output logic [     OP_W-1:0] m_axis_op_tdata,
    output logic [OP_USER_W-1:0] m_axis_op_tuser,

    jrb_qec_corr_if.frame corr_x,  // X decoder rows, flip Z bits
    jrb_qec_corr_if.frame corr_z,  // Z decoder rows, flip X bits
    jrb_qec_flip_if.frame flip,
    jrb_qec_ctl_if.frame  ctl
);

  localparam int unsigned NDATA = D * D;
  localparam int unsigned PTR_W = $clog2(OPQ_SLOTS) + 1;

  // OP QUEUE
  logic                     fwd_valid;
  op_t                      fwd_op;
  logic                     fwd_late;
  opclass_e                 fwd_class;
  logic                     fwd_advance;

  logic                     frm_valid;
  logic     [  ROUND_W-1:0] frm_stamp;
  logic     [OP_CODE_W-1:0] frm_code;
  logic                     frm_late;
  opclass_e                 frm_class;
  logic     [       NQ-1:0] frm_select_a;
  logic     [       NQ-1:0] frm_select_b;
  logic                     frm_at_fwd;
  logic                     frm_advance;
  logic                     intake_busy;
  logic     [    PTR_W-1:0] level;

  // ROTATION HAND-OVER
  // The frame pointer executes a Z rotation while the forward pointer waits on it, and then
  // stands one entry ahead until the rotation has been presented.
  logic                     rot_executed;
  logic                     rot_x;  // x bit of qubit a when the rotation executed
  logic                     x_sent;  // the inserted X has been presented

  jrb_qec_frame_opq #(
      .DEPTH(OPQ_SLOTS)
  ) u_opq (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl.clear),
      .round_next  (ctl.round_next),
      .s_valid     (s_axis_op_tvalid),
      .s_ready     (s_axis_op_tready),
      .s_data      (s_axis_op_tdata),
      .err_bad_op  (ctl.err_bad_op),
      .err_late    (ctl.err_late),
      .err_stamp   (ctl.err_stamp),
      .fwd_valid   (fwd_valid),
      .fwd_op      (fwd_op),
      .fwd_late    (fwd_late),
      .fwd_class   (fwd_class),
      .fwd_advance (fwd_advance),
      .frm_valid   (frm_valid),
      .frm_stamp   (frm_stamp),
      .frm_code    (frm_code),
      .frm_late    (frm_late),
      .frm_class   (frm_class),
      .frm_select_a(frm_select_a),
      .frm_select_b(frm_select_b),
      .frm_at_fwd  (frm_at_fwd),
      .frm_advance (frm_advance),
      .frm_ahead   (rot_executed),
      .intake_busy (intake_busy),
      .level       (level)
  );

  assign ctl.opq_level = LEVEL_W'(level);

  // FORWARD POINTER
  logic out_valid;
  op_t out_op;
  logic [OP_USER_W-1:0] out_user;
  logic reserve_q;
  logic out_free;
  logic insert_due;
  logic skip;
  logic send_op;
  logic send_x;
  logic load;
  op_t inserted_op;
  logic [OP_USER_W-1:0] op_user;

  assign out_free   = !out_valid || m_axis_op_tready;
  assign insert_due = rot_x && !x_sent;

  always_comb begin
    skip    = 1'b0;
    send_op = 1'b0;
    send_x  = 1'b0;
    if (fwd_valid) begin
      unique case (fwd_class)
        OPCLASS_PAULI: skip = 1'b1;
        OPCLASS_MEASURE: send_op = out_free && flip.room;
        OPCLASS_ROTATION: begin
          send_op = out_free && rot_executed && !insert_due;
          send_x  = out_free && rot_executed && insert_due;
        end
        default: send_op = out_free;
      endcase
    end
  end

  assign fwd_advance = !ctl.clear && (skip || send_op);
  assign load = !ctl.clear && (send_op || send_x);

  always_comb begin
    inserted_op = '0;
    inserted_op.stamp = fwd_op.stamp;
    inserted_op.code = OPC_X;
    inserted_op.qubit_a = fwd_op.qubit_a;
    op_user = '0;
    op_user[OP_USER_LATE] = fwd_late;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_op <= '0;
      out_user <= '0;
      reserve_q <= 1'b0;
    end else begin
      reserve_q <= load && send_op && (fwd_class == OPCLASS_MEASURE);
      if (load) begin
        out_valid <= 1'b1;
        out_op <= send_x ? inserted_op : fwd_op;
        out_user <= send_x ? OP_USER_W'(1) << OP_USER_INSERTED : op_user;
      end else if (m_axis_op_tready) begin
        out_valid <= 1'b0;
      end
    end
  end

  assign m_axis_op_tvalid = rst_n && out_valid;
  assign m_axis_op_tdata = out_op;
  assign m_axis_op_tuser = out_user;

  assign flip.reserve = reserve_q;
  assign flip.qubit = out_op.qubit_a;
  assign flip.basis = out_op.code == OPC_MX;

  // CORRECTION ROWS
  // The head of each correction queue is taken into a row register before it is applied, and
  // the frontiers are sampled a cycle late, so that the frame pointer decides from its own
  // registers. A late frontier only delays an op, because frontiers never move back. With the
  // row register empty the decoder's queue was empty a cycle earlier, so every row before a
  // frontier reached then has been applied.
  logic               held_x_valid;
  logic [ROUND_W-1:0] held_x_round;
  logic [  NDATA-1:0] held_x_bits;
  logic               held_z_valid;
  logic [ROUND_W-1:0] held_z_round;
  logic [  NDATA-1:0] held_z_bits;
  logic [ROUND_W-1:0] frontier_x_q;
  logic [ROUND_W-1:0] frontier_z_q;

  // FRAME POINTER CONDITIONS
  logic               frm_turn;
  logic               reach_x;
  logic               reach_z;
  logic               behind_x;
  logic               behind_z;
  logic               frm_free;
  logic               apply_x;
  logic               apply_z;
  logic               exec;

  assign reach_x = !round_before(frontier_x_q, frm_stamp);
  assign reach_z = !round_before(frontier_z_q, frm_stamp);
  assign behind_x = held_x_valid && round_before(held_x_round, frm_stamp);
  assign behind_z = held_z_valid && round_before(held_z_round, frm_stamp);

  // An op still in the intake register already counts as waiting at the frame pointer.
  assign apply_x = !ctl.clear && held_x_valid && (frm_valid ? behind_x : !intake_busy);
  assign apply_z = !ctl.clear && held_z_valid && (frm_valid ? behind_z : !intake_busy);

  assign corr_x.ready = rst_n && !ctl.clear && (!held_x_valid || apply_x);
  assign corr_z.ready = rst_n && !ctl.clear && (!held_z_valid || apply_z);

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.clear) begin
      held_x_valid <= 1'b0;
      held_x_round <= '0;
      held_x_bits  <= '0;
    end else if (corr_x.ready) begin
      held_x_valid <= corr_x.valid;
      held_x_round <= corr_x.round;
      held_x_bits  <= corr_x.bits[NDATA-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.clear) begin
      held_z_valid <= 1'b0;
      held_z_round <= '0;
      held_z_bits  <= '0;
    end else if (corr_z.ready) begin
      held_z_valid <= corr_z.valid;
      held_z_round <= corr_z.round;
      held_z_bits  <= corr_z.bits[NDATA-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frontier_x_q <= '0;
      frontier_z_q <= '0;
    end else begin
      frontier_x_q <= corr_x.frontier;
      frontier_z_q <= corr_z.frontier;
    end
  end

  assign frm_turn = frm_valid && !rot_executed && (!frm_at_fwd || (frm_class == OPCLASS_ROTATION));
  assign frm_free = frm_late || (reach_x && reach_z && !behind_x && !behind_z);
  assign exec = !ctl.clear && frm_turn && frm_free && !apply_x && !apply_z;
  assign frm_advance = exec;

  // FRAME RULES
  logic [NQ-1:0] frame_x;
  logic [NQ-1:0] frame_z;
  logic [NQ-1:0] frame_x_next;
  logic [NQ-1:0] frame_z_next;
  logic xa;
  logic za;
  logic xb;
  logic zb;
  logic new_xa;
  logic new_za;
  logic new_xb;
  logic new_zb;
  logic write_b;

  assign xa = |(frame_x & frm_select_a);
  assign za = |(frame_z & frm_select_a);
  assign xb = |(frame_x & frm_select_b);
  assign zb = |(frame_z & frm_select_b);

  always_comb begin
    new_xa  = xa;
    new_za  = za;
    new_xb  = xb;
    new_zb  = zb;
    write_b = 1'b0;
    case (frm_code)
      OPC_X: new_xa = !xa;
      OPC_Y: begin
        new_xa = !xa;
        new_za = !za;
      end
      OPC_Z: new_za = !za;
      OPC_H: begin
        new_xa = za;
        new_za = xa;
      end
      OPC_S, OPC_SDG: new_za = za ^ xa;
      OPC_SX, OPC_SXDG: new_xa = xa ^ za;
      OPC_CNOT: begin
        new_xb  = xb ^ xa;
        new_za  = za ^ zb;
        write_b = 1'b1;
      end
      OPC_CZ: begin
        new_za  = za ^ xb;
        new_zb  = zb ^ xa;
        write_b = 1'b1;
      end
      OPC_SWAP: begin
        new_xa  = xb;
        new_za  = zb;
        new_xb  = xa;
        new_zb  = za;
        write_b = 1'b1;
      end
      OPC_T, OPC_TDG, OPC_PHASE: new_xa = 1'b0;
      OPC_RESET: begin
        new_xa = 1'b0;
        new_za = 1'b0;
      end
      default: ;
    endcase
  end

  // An op and a correction never share a cycle, so the two updates need no ordering here.
  always_comb begin
    frame_x_next = frame_x ^ (apply_z ? NQ'(held_z_bits) : '0);
    frame_z_next = frame_z ^ (apply_x ? NQ'(held_x_bits) : '0);
    if (exec) begin
      for (int q = 0; q < NQ; q++) begin
        if (frm_select_a[q]) begin
          frame_x_next[q] = new_xa;
          frame_z_next[q] = new_za;
        end else if (write_b && frm_select_b[q]) begin
          frame_x_next[q] = new_xb;
          frame_z_next[q] = new_zb;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.clear) begin
      frame_x <= '0;
      frame_z <= '0;
    end else begin
      frame_x <= frame_x_next;
      frame_z <= frame_z_next;
    end
  end

  assign ctl.frame_x = frame_x;
  assign ctl.frame_z = frame_z;

  // ROTATION STATE
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.clear) begin
      rot_executed <= 1'b0;
      rot_x <= 1'b0;
      x_sent <= 1'b0;
    end else begin
      if (exec && (frm_class == OPCLASS_ROTATION)) begin
        rot_executed <= 1'b1;
        rot_x <= xa;
      end
      if (send_x) x_sent <= 1'b1;
      if (fwd_advance && (fwd_class == OPCLASS_ROTATION)) begin
        rot_executed <= 1'b0;
        rot_x <= 1'b0;
        x_sent <= 1'b0;
      end
    end
  end

  // FLIP SLOT FILL
  logic fill_q;
  logic flip_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
      flip_q <= 1'b0;
    end else begin
      fill_q <= exec && (frm_class == OPCLASS_MEASURE);
      flip_q <= (frm_code == OPC_MX) ? za : xa;
    end
  end

  assign flip.fill = fill_q;
  assign flip.flip = flip_q;

endmodule
