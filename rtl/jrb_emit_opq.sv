// Op queue of one lane, up to four writes and one read a cycle.
module jrb_emit_opq
  import jrb_pkg::*;
#(
    parameter  int unsigned DEPTH = 2 * OPQ_DEPTH,
    parameter  int unsigned START = OPQ_DEPTH,      // entries that allow a shot start
    localparam int unsigned PW    = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // WRITE
    input  logic        wr_valid,
    input  logic  [2:0] wr_count,  // 0 .. 4 entries
    input  slot_t [3:0] wr_data,
    output logic        wr_room,   // four entries free

    // READ
    output logic  head_valid,
    output slot_t head,
    input  logic  pop,
    output logic  start_ok,    // START entries or a whole shot present

    // FLUSH
    input logic truncate,  // keep entries up to the first end marker
    input logic clear
);

  slot_t        mem            [DEPTH];
  logic  [PW:0] wr_ptr;
  logic  [PW:0] rd_ptr;
  logic  [PW:0] count;
  logic  [PW:0] wr_ptr_next;
  logic  [PW:0] rd_ptr_next;

  // end markers held, oldest first
  logic  [PW:0] end_ptr        [    2];
  logic  [ 1:0] end_count;
  logic  [ 1:0] end_count_next;
  logic  [PW:0] end_ptr_next   [    2];

  logic  [ 3:0] write_enable;
  logic  [ 3:0] write_end;
  logic         push_end;
  logic  [PW:0] push_end_ptr;
  logic         pop_end;
  logic         drop_tail;

  // LEVELS
  assign count = wr_ptr - rd_ptr;
  assign wr_room = count <= (PW + 1)'(DEPTH - 4);
  assign head_valid = count != '0;
  assign head = mem[rd_ptr[PW-1:0]];
  assign start_ok = (count >= (PW + 1)'(START)) || (end_count != 2'd0);

  // WRITE LANES
  always_comb begin
    push_end = 1'b0;
    push_end_ptr = wr_ptr;
    for (int k = 0; k < 4; k++) begin
      write_enable[k] = wr_valid && (3'(k) < wr_count);
      write_end[k] = write_enable[k] && (wr_data[k].op == OP_MEAS);
      if (write_end[k]) begin
        push_end = 1'b1;
        push_end_ptr = wr_ptr + (PW + 1)'(k);
      end
    end
  end

  assign pop_end   = pop && head_valid && (head.op == OP_MEAS);

  // A flush while the running shot still plays keeps that shot's entries only. Once its
  // end marker is queued, everything behind the marker belongs to dropped shots.
  assign drop_tail = truncate && (end_count != 2'd0);

  // POINTERS
  always_comb begin
    rd_ptr_next = rd_ptr + (PW + 1)'(pop && head_valid);
    wr_ptr_next = wr_ptr + (wr_valid ? (PW + 1)'(wr_count) : '0);
    end_ptr_next = end_ptr;
    end_count_next = end_count;
    unique case ({
      push_end, pop_end
    })
      2'b10: begin
        end_ptr_next[end_count[0]] = push_end_ptr;
        end_count_next = end_count + 2'd1;
      end
      2'b01: begin
        end_ptr_next[0] = end_ptr[1];
        end_count_next  = end_count - 2'd1;
      end
      2'b11: begin
        if (end_count == 2'd1) begin
          end_ptr_next[0] = push_end_ptr;
        end else begin
          end_ptr_next[0] = end_ptr[1];
          end_ptr_next[1] = push_end_ptr;
        end
      end
      default: ;
    endcase
    if (clear) begin
      wr_ptr_next = rd_ptr_next;
      end_count_next = 2'd0;
    end else if (drop_tail) begin
      wr_ptr_next = end_ptr[0] + (PW + 1)'(1);
      end_ptr_next = end_ptr;
      end_count_next = pop_end ? 2'd0 : 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      end_count <= 2'd0;
      end_ptr[0] <= '0;
      end_ptr[1] <= '0;
    end else begin
      wr_ptr <= wr_ptr_next;
      rd_ptr <= rd_ptr_next;
      end_count <= end_count_next;
      end_ptr <= end_ptr_next;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    for (int k = 0; k < 4; k++) begin
      if (write_enable[k] && !clear && !drop_tail) begin
        mem[PW'(wr_ptr+(PW+1)'(k))] <= wr_data[k];
      end
    end
  end

endmodule
