// Shot record and expected lane streams shared by the generation benches.
package jrb_gen_pkg;
  import jrb_pkg::*;
  import jrb_model_dpi::*;

  class shot_c;
    int unsigned          id;
    bit                   new_block;
    mode_e                mode                = MODE_RB1;
    logic        [NQ-1:0] mask;
    int                   seq_idx;
    int                   len_idx;
    int                   length;
    bit                   ilv_en;
    int                   ilv_idx;
    logic        [  63:0] seed;
    int                   cliffs    [NQ] [$];
    int                   recovery  [NQ];
    bit                   done      [NQ];

    function bit lane_used(int g);
      return mask[g] && length != 0 && (mode == MODE_RB1 || (mode == MODE_RB2 && g < NPAIR));
    endfunction

    // expected indices and recovery of every lane the shot uses
    function void predict();
      int unsigned s0, s1, s2, s3;
      int mode2q;
      chandle lane;
      mode2q = int'(mode == MODE_RB2);
      for (int g = 0; g < NQ; g++) begin
        cliffs[g].delete();
        done[g] = !lane_used(g);
        if (done[g]) continue;
        jrb_block_state(seed[31:0], seed[63:32], g, len_idx, seq_idx, s0, s1, s2, s3);
        lane = jrb_lane_new(mode2q, s0, s1, s2, s3);
        for (int i = 0; i < length; i++) cliffs[g].push_back(jrb_lane_next(lane));
        jrb_lane_free(lane);
        recovery[g] = jrb_recovery(mode2q, int'(ilv_en), ilv_idx, length, seed[31:0], seed[63:32],
                                   g, len_idx, seq_idx);
      end
    endfunction

    function bit finished();
      foreach (done[g]) if (!done[g]) return 1'b0;
      return 1'b1;
    endfunction
  endclass

endpackage
