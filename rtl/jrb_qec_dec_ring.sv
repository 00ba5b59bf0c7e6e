// Uncommitted layers of one stabilizer type, oldest at entry 0.
module jrb_qec_dec_ring
  import jrb_qec_pkg::*;
#(
    parameter  int unsigned S       = 12,
    parameter  int unsigned W       = 10,
    parameter  int unsigned DEPTH   = 15,
    parameter  int unsigned HEADS   = 3,                 // entries whose round is read
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // APPEND
    input logic append,
    input logic [S-1:0] append_defects,
    input logic [ROUND_W-1:0] append_round,
    input logic append_first,
    input logic append_perfect,
    input logic append_mark,  // immediate end mark
    input logic mark_newest,  // deferred end mark on the newest layer unless marked

    // COMMIT
    input logic pop,

    // STATE
    output logic [COUNT_W-1:0]              count,
    output logic                            full,
    output logic [      W-1:0][      S-1:0] defects,
    output logic [      W-1:0]              mark,
    output logic [      W-1:0]              deferred,
    output logic [      W-1:0]              perfect,
    output logic                            first,     // entry 0
    output logic [  HEADS-1:0][ROUND_W-1:0] round
);

  typedef struct packed {
    logic [S-1:0]       defects;
    logic [ROUND_W-1:0] round;
    logic               first;
    logic               perfect;
    logic               mark;
    logic               deferred;
  } entry_t;

  entry_t [  DEPTH-1:0] entry_q;
  entry_t [  DEPTH-1:0] marked;
  entry_t [  DEPTH-1:0] entry_d;
  entry_t               incoming;
  logic   [COUNT_W-1:0] count_q;
  logic   [COUNT_W-1:0] write_index;

  // DEFERRED MARK
  always_comb begin
    marked = entry_q;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (mark_newest && (COUNT_W'(i + 1) == count_q) && !entry_q[i].mark) begin
        marked[i].mark     = 1'b1;
        marked[i].deferred = 1'b1;
      end
    end
  end

  // SHIFT AND APPEND
  // A pop and an append in one cycle write the new layer one entry lower, at the
  // place the shift frees.
  assign incoming = '{
          defects: append_defects,
          round: append_round,
          first: append_first,
          perfect: append_perfect,
          mark: append_mark,
          deferred: 1'b0
      };
  assign write_index = count_q - COUNT_W'(pop);

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (pop) entry_d[i] = (i + 1 < DEPTH) ? marked[(i+1)%DEPTH] : '0;
      else entry_d[i] = marked[i];
      if (append && (write_index == COUNT_W'(i))) entry_d[i] = incoming;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_q <= '0;
      count_q <= '0;
    end else begin
      entry_q <= entry_d;
      count_q <= count_q + COUNT_W'(append) - COUNT_W'(pop);
    end
  end

  // OUTPUTS
  assign count = count_q;
  assign full  = count_q == COUNT_W'(DEPTH);
  assign first = entry_q[0].first;

  always_comb begin
    for (int unsigned r = 0; r < W; r++) begin
      defects[r]  = entry_q[r].defects;
      mark[r]     = entry_q[r].mark;
      deferred[r] = entry_q[r].deferred;
      perfect[r]  = entry_q[r].perfect;
    end
    for (int unsigned h = 0; h < HEADS; h++) round[h] = entry_q[h].round;
  end

endmodule
