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
  localparam logic [31:0] SIGMA0 = 32'h6170_7865;
  localparam logic [31:0] SIGMA1 = 32'h3320_646e;

  typedef enum logic [1:0] {
    SEED_IDLE = 2'd0,
    SEED_RUN  = 2'd1,
    SEED_DONE = 2'd2
  } seed_state_e;

  seed_state_e       fsm;
  logic        [4:0] step;
  logic [31:0] a, b, c, d;
  logic [31:0] sum;
  logic [31:0] mixed;
  logic [31:0] salt;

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

  // QUARTER ROUND STEP
  assign sum   = step[0] ? c + d : a + b;
  assign mixed = step[0] ? b ^ sum : d ^ sum;
  assign salt  = 32'((GROUP << 12) | (32'(len_idx) << 8) | 32'(seq_idx));

  always_ff @(posedge clk) begin
    if (start && fsm != SEED_RUN) begin
      a <= seed[31:0];
      b <= seed[63:32];
      c <= SIGMA0 ^ salt;
      d <= SIGMA1;
    end else if (fsm == SEED_RUN) begin
      unique case (step[1:0])
        2'd0: begin
          a <= sum;
          d <= {mixed[15:0], mixed[31:16]};
        end
        2'd1: begin
          c <= sum;
          b <= {mixed[19:0], mixed[31:20]};
        end
        2'd2: begin
          a <= sum;
          d <= {mixed[23:0], mixed[31:24]};
        end
        default: begin
          c <= sum;
          b <= {mixed[24:0], mixed[31:25]};
        end
      endcase
    end
  end

  // RESULT
  assign busy  = fsm == SEED_RUN;
  assign done  = fsm == SEED_DONE;
  assign state = {d, c, b, (a | b | c | d) == '0 ? 32'd1 : a};

endmodule
