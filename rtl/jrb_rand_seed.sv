// Block seeding of one lane: eight ChaCha quarter rounds, one add a cycle.
module jrb_rand_seed
  import jrb_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    input  logic [  SEED_W-1:0] seed,
    input  logic [LENIDX_W-1:0] len_idx,
    input  logic [   SEQ_W-1:0] seq_idx,
    input  logic                clear,
    output logic                busy,
    output logic                done,
    output logic [  PRNG_W-1:0] state     // {s3, s2, s1, s0}
);

  localparam int unsigned STEPS = 32;  // eight rounds of four adds
  localparam int unsigned NROT = 4;
  localparam logic [31:0] SIGMA0 = 32'h6170_7865;
  localparam logic [31:0] SIGMA1 = 32'h3320_646e;

  typedef enum logic [1:0] {
    SEED_IDLE = 2'd0,
    SEED_RUN  = 2'd1,
    SEED_DONE = 2'd2
  } seed_state_e;

  seed_state_e            fsm;
  logic        [     4:0] step;
  logic        [NROT-1:0] rot_sel;  // one-hot: rotate by 16, 12, 8, 7
  logic                   load;
  logic                   run;
  logic        [    31:0] add_x;
  logic        [    31:0] add_y;
  logic        [    31:0] mix_z;
  logic        [    31:0] spare_w;
  logic        [    31:0] sum;
  logic        [    31:0] mixed;
  logic        [    31:0] rotated;
  logic        [    31:0] salt;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fsm  <= SEED_IDLE;
      step <= '0;
    end else begin
      unique case (fsm)
        SEED_IDLE: begin
          if (start) fsm <= SEED_RUN;
          step <= '0;
        end
        SEED_RUN: begin
          step <= step + 5'd1;
          if (step == 5'(STEPS - 1)) fsm <= SEED_DONE;
        end
        SEED_DONE: if (start) fsm <= SEED_RUN;
        default:   fsm <= SEED_IDLE;
      endcase
    end
  end

  assign load = start && fsm != SEED_RUN;
  assign run  = fsm == SEED_RUN;

  // The rotation select is a one-hot ring stepped with the rounds, so no
  // decode of the step count sits in front of the adder.
  always_ff @(posedge clk) begin
    if (!rst_n || load) rot_sel <= NROT'(1);
    else if (run) rot_sel <= {rot_sel[NROT-2:0], rot_sel[NROT-1]};
  end

  // QUARTER ROUND STEP
  // Every step is x += y, z = (z ^ x) <<< k on fixed registers. The words
  // trade places after each step, so the adder never sees an operand mux:
  // step 0 holds (a, b, d, c) in (x, y, z, w), step 1 holds (c, d, b, a), and
  // after an even number of steps the order is back to (a, b, d, c).
  assign sum   = add_x + add_y;
  assign mixed = mix_z ^ sum;
  assign salt  = 32'((GROUP << 12) | (32'(len_idx) << 8) | 32'(seq_idx));

  always_comb begin
    rotated = '0;
    if (rot_sel[0]) rotated = rotated | {mixed[15:0], mixed[31:16]};
    if (rot_sel[1]) rotated = rotated | {mixed[19:0], mixed[31:20]};
    if (rot_sel[2]) rotated = rotated | {mixed[23:0], mixed[31:24]};
    if (rot_sel[3]) rotated = rotated | {mixed[24:0], mixed[31:25]};
  end

  always_ff @(posedge clk) begin
    if (load) begin
      add_x   <= seed[31:0];
      add_y   <= seed[63:32];
      mix_z   <= SIGMA1;
      spare_w <= SIGMA0 ^ salt;
    end else if (run) begin
      add_x   <= spare_w;
      add_y   <= rotated;
      mix_z   <= add_y;
      spare_w <= sum;
    end
  end

  // RESULT
  // a = x, b = y, c = w, d = z once the rounds are done
  assign busy  = run;
  assign done  = fsm == SEED_DONE;
  assign state = {mix_z, spare_w, add_y, (add_x | add_y | spare_w | mix_z) == '0 ? 32'd1 : add_x};

endmodule
