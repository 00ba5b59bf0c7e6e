module jrb_qec_tb_cover
  import jrb_qec_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  axil_arvalid,
    input logic                  axil_arready,
    input logic [   AXIL_AW-1:0] axil_araddr,
    input logic                  axil_rvalid,
    input logic                  axil_rready,
    input logic [   AXIL_DW-1:0] axil_rdata,
    input logic [           1:0] axil_rresp,
    input logic                  syn_tvalid,
    input logic                  syn_tready,
    input logic [SYN_USER_W-1:0] syn_tuser,
    input logic                  op_tvalid,
    input logic                  op_tready,
    input logic [ OP_USER_W-1:0] op_tuser
);

  // POINT NUMBERS
  localparam int CP_ERR = 0;  // NERR points, in ERR_COUNT order
  localparam int CP_ONE_TYPE_PERFECT_X = NERR;
  localparam int CP_ONE_TYPE_PERFECT_Z = NERR + 1;
  localparam int CP_DISCARDS = NERR + 2;
  localparam int CP_STALLS = NERR + 3;
  localparam int CP_INSERTED_X = NERR + 4;
  localparam int CP_LATE_FORWARD = NERR + 5;
  localparam int CP_ONE_ROUND_STREAM = NERR + 6;
  localparam int CP_CLEAR_OPEN_STREAM = NERR + 7;
  localparam int CP_RESET_OPEN_STREAM = NERR + 8;
  localparam int POINTS = NERR + 9;

  function automatic string label(input int point);
    case (point)
      CP_ERR + ERR_NO_STREAM: return "cp_qec_err_no_stream";
      CP_ERR + ERR_PERFECT: return "cp_qec_err_perfect";
      CP_ERR + ERR_FIRST: return "cp_qec_err_first";
      CP_ERR + ERR_BAD_OP: return "cp_qec_err_bad_op";
      CP_ERR + ERR_LATE: return "cp_qec_err_late";
      CP_ERR + ERR_STAMP: return "cp_qec_err_stamp";
      CP_ERR + ERR_UNPAIRED: return "cp_qec_err_unpaired";
      CP_ONE_TYPE_PERFECT_X: return "cp_qec_one_type_perfect_x";
      CP_ONE_TYPE_PERFECT_Z: return "cp_qec_one_type_perfect_z";
      CP_DISCARDS: return "cp_qec_discards";
      CP_STALLS: return "cp_qec_stalls";
      CP_INSERTED_X: return "cp_qec_inserted_x";
      CP_LATE_FORWARD: return "cp_qec_late_forward";
      CP_ONE_ROUND_STREAM: return "cp_qec_one_round_stream";
      CP_CLEAR_OPEN_STREAM: return "cp_qec_clear_open_stream";
      CP_RESET_OPEN_STREAM: return "cp_qec_reset_open_stream";
      default: return "";
    endcase
  endfunction

  int hits[POINTS];  // rising edges on which each point held

  // Hits of the point with this label, or -1 for a label that names no point.
  function automatic int hits_of(input string name);
    for (int i = 0; i < POINTS; i++) if (label(i) == name) return hits[i];
    return -1;
  endfunction

  // TESTBENCH KNOWLEDGE
  // The monitor updates these on rising edges, so they are read on falling edges, and each flag
  // then holds for exactly the next rising edge.
  bit stream_open;  // as the specification defines it, from the accepted beats
  bit clear_now;  // this cycle is a clear cycle

  initial begin
    foreach (hits[i]) hits[i] = 0;
    stream_open = 0;
    clear_now = 0;
  end

  always @(negedge clk) begin
    stream_open = tb_qec.stream_open;
    clear_now = tb_qec.ctrl_cycle == tb_qec.cycle && tb_qec.ctrl_action[0];
  end

  // PORT EVENTS
  logic [AXIL_AW-1:0] read_address;
  logic read_nonzero;
  logic beat_taken;
  logic final_perfect;
  logic op_taken;
  logic [POINTS-1:0] seen;

  always_comb begin
    read_nonzero = axil_rvalid && axil_rready && axil_rresp == 2'd0 && axil_rdata != 0;
    beat_taken = syn_tvalid && syn_tready;
    final_perfect = beat_taken && stream_open && syn_tuser[SYN_FINAL] && syn_tuser[SYN_PERFECT];
    op_taken = op_tvalid && op_tready;

    seen = '0;
    for (int i = 0; i < NERR; i++)
    seen[CP_ERR+i] = read_nonzero && read_address == REG_ERR_COUNT + AXIL_AW'(4 * i);
    seen[CP_ONE_TYPE_PERFECT_X] = final_perfect && syn_tuser[SYN_X_VALID] &&
        !syn_tuser[SYN_Z_VALID];
    seen[CP_ONE_TYPE_PERFECT_Z] = final_perfect && syn_tuser[SYN_Z_VALID] &&
        !syn_tuser[SYN_X_VALID];
    seen[CP_DISCARDS] = read_nonzero && read_address == REG_DISCARDS;
    seen[CP_STALLS] = read_nonzero && (read_address == REG_TYPE_X + AXIL_AW'(4 * TREG_STALLS) ||
                                       read_address == REG_TYPE_Z + AXIL_AW'(4 * TREG_STALLS));
    seen[CP_INSERTED_X] = op_taken && op_tuser[OP_USER_INSERTED];
    seen[CP_LATE_FORWARD] = op_taken && op_tuser[OP_USER_LATE];
    seen[CP_ONE_ROUND_STREAM] = beat_taken && !stream_open && syn_tuser[SYN_FIRST] &&
        syn_tuser[SYN_FINAL];
    seen[CP_CLEAR_OPEN_STREAM] = clear_now && stream_open;
    seen[CP_RESET_OPEN_STREAM] = !rst_n && stream_open;
    if (!rst_n) seen[CP_RESET_OPEN_STREAM-1:0] = '0;
  end

  always @(posedge clk) begin
    foreach (hits[i]) if (seen[i]) hits[i]++;
    if (rst_n && axil_arvalid && axil_arready) read_address = {axil_araddr[AXIL_AW-1:2], 2'b00};
  end

  // Names of the points hit, for the log
  final begin
    string names;
    int count;
    names = "";
    count = 0;
    foreach (hits[i])
    if (hits[i] > 0) begin
      names = {names, " ", label(i)};
      count++;
    end
    $display("testbench cover points: %0d of %0d hit:%s", count, POINTS, names);
  end

  // COVER POINTS
  // A read of an error counter returning non-zero
  cp_qec_err_no_stream :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_ERR+ERR_NO_STREAM]);
  cp_qec_err_perfect :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_ERR+ERR_PERFECT]);
  cp_qec_err_first :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_ERR+ERR_FIRST]);
  cp_qec_err_bad_op :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_ERR+ERR_BAD_OP]);
  cp_qec_err_late :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_ERR+ERR_LATE]);
  cp_qec_err_stamp :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_ERR+ERR_STAMP]);
  cp_qec_err_unpaired :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_ERR+ERR_UNPAIRED]);

  // An open stream closed by a FINAL PERFECT beat of one type
  cp_qec_one_type_perfect_x :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_ONE_TYPE_PERFECT_X]);
  cp_qec_one_type_perfect_z :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_ONE_TYPE_PERFECT_Z]);

  // Reads of DISCARDS and STALLS returning non-zero
  cp_qec_discards :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_DISCARDS]);
  cp_qec_stalls :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_STALLS]);

  // Ops out with each TUSER flag
  cp_qec_inserted_x :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_INSERTED_X]);
  cp_qec_late_forward :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_LATE_FORWARD]);

  // Stream framing against clear and reset
  cp_qec_one_round_stream :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_ONE_ROUND_STREAM]);
  cp_qec_clear_open_stream :
  cover property (@(posedge clk) disable iff (!rst_n) seen[CP_CLEAR_OPEN_STREAM]);
  cp_qec_reset_open_stream :
  cover property (@(posedge clk) seen[CP_RESET_OPEN_STREAM]);

endmodule
