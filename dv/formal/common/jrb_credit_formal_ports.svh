    // FLUSH, as the algebra and the emitter lane see it
    input logic                flush,
    input logic                keep_valid,
    input logic [SHOTID_W-1:0] keep_id,
    input logic                lane_keep,
    input logic [SHOTID_W-1:0] lane_keep_id,

    input logic pop
