    input logic clk,
    input logic rst_n,

    input logic [DUR_W-1:0] dur_x90,
    input logic [DUR_W-1:0] dur_x180,
    input logic [DUR_W-1:0] dur_cz,

    input logic                        start_allowed,
    input logic [      NQ-1:0]         head_lane_en,
    input logic [      NQ-1:0]         head_phys_en,
    input logic [      NQ-1:0][QW-1:0] head_sel,
    input logic                        head_reset_en,
    input logic [SHOTID_W-1:0]         head_id,

    input slot_t [NQ-1:0] lane_head,
    input logic  [NQ-1:0] lane_head_valid,

    input logic                win_end,
    input logic                abort,
    input logic                state_valid,
    input logic                state_invalid,
    input logic [SHOTID_W-1:0] state_id,
    input logic [      NQ-1:0] state_bits,

    input logic tready
