    input logic clk,
    input logic rst_n,

    input cfg_t  cfg,
    input logic  shot_valid,
    input shot_t shot_data,

    input logic   [NQ-1:0] cliff_valid,
    input cliff_t [NQ-1:0] cliff_data,
    input logic   [NQ-1:0] pair_valid,
    input cliff_t [NQ-1:0] pair_data,

    input logic abort,
    input logic flush,

    input logic          grant,
    input logic          win_end,
    input logic          meas_ready,
    input logic          state_valid,
    input logic          state_invalid,
    input tag_t          state_tag,
    input logic [NQ-1:0] state_bits,
    input logic          tready
