// Import declarations of the reference model.
package jrb_model_dpi;

  // SINGLE-QUBIT CLIFFORDS
  import "DPI-C" function int jrb_c1_mul(
    input int a,
    input int b
  );
  import "DPI-C" function int jrb_c1_inv(input int a);
  import "DPI-C" function int jrb_c1_dec(input int a);
  import "DPI-C" function int jrb_c1_to_tab(input int a);

  // TWO-QUBIT CLIFFORDS
  import "DPI-C" function int jrb_c2_mul(
    input int a,
    input int b
  );
  import "DPI-C" function int jrb_c2_inv(input int a);
  import "DPI-C" function int jrb_c2_to_tab(input int idx);
  import "DPI-C" function int jrb_c2_from_tab(input int tab);
  import "DPI-C" function int jrb_c2_emit(input int s);
  import "DPI-C" function int jrb_c2_dec(
    input int idx,
    input int qubit
  );

  // NATIVE OPS ON A PACKED TABLEAU
  import "DPI-C" function int jrb_tab_identity();
  import "DPI-C" function int jrb_tab_apply(
    input int tab,
    input int qubit,
    input int op,
    input int vz
  );

  // RANDOM NUMBERS
  import "DPI-C" function void jrb_block_state(
    input int unsigned seed_lo,
    input int unsigned seed_hi,
    input int group,
    input int len_idx,
    input int seq_idx,
    output int unsigned s0,
    output int unsigned s1,
    output int unsigned s2,
    output int unsigned s3
  );
  import "DPI-C" function int unsigned jrb_xoshiro_next(
    inout int unsigned s0,
    inout int unsigned s1,
    inout int unsigned s2,
    inout int unsigned s3
  );
  import "DPI-C" function chandle jrb_lane_new(
    input int mode2q,
    input int unsigned s0,
    input int unsigned s1,
    input int unsigned s2,
    input int unsigned s3
  );
  import "DPI-C" function int jrb_lane_next(input chandle lane);
  import "DPI-C" function int jrb_lane_words(input chandle lane);
  import "DPI-C" function void jrb_lane_free(input chandle lane);
  import "DPI-C" function int jrb_recovery(
    input int mode2q,
    input int ilv_en,
    input int ilv_idx,
    input int length,
    input int unsigned seed_lo,
    input int unsigned seed_hi,
    input int group,
    input int len_idx,
    input int seq_idx
  );

  // DEMODULATION AND DISCRIMINATION
  import "DPI-C" function chandle jrb_dm_new(
    input int unsigned ftw,
    input int unsigned phase
  );
  import "DPI-C" function void jrb_dm_beat(
    input chandle dm,
    input int valid,
    input int x0,
    input int x1,
    input int x2,
    input int x3,
    input int x4,
    input int x5,
    input int wi,
    input int wq
  );
  import "DPI-C" function real jrb_dm_i(input chandle dm);
  import "DPI-C" function real jrb_dm_q(input chandle dm);
  import "DPI-C" function int jrb_dm_over(input chandle dm);
  import "DPI-C" function real jrb_dm_full_scale();
  import "DPI-C" function void jrb_dm_free(input chandle dm);
  import "DPI-C" function int jrb_disc(
    input longint i,
    input longint q,
    input int ci,
    input int cq,
    input int thresh
  );

  // JOBS AND SHOTS
  import "DPI-C" function chandle jrb_job_new(
    input int mode,
    input int mask,
    input int unsigned qmap,
    input int ilv_en,
    input int ilv_idx,
    input int reset_en,
    input int job_id,
    input int nlen,
    input int nseq,
    input int shots,
    input int unsigned seed_lo,
    input int unsigned seed_hi
  );
  import "DPI-C" function void jrb_job_set_len(
    input chandle job,
    input int len_idx,
    input int length
  );
  import "DPI-C" function void jrb_job_set_dur(
    input chandle job,
    input int dur_x90,
    input int dur_x180,
    input int dur_cz
  );
  import "DPI-C" function int jrb_job_bad(input chandle job);
  import "DPI-C" function longint jrb_job_total_shots(input chandle job);
  import "DPI-C" function int jrb_job_next_shot(input chandle job);
  import "DPI-C" function longint jrb_job_shots_started(input chandle job);
  import "DPI-C" function void jrb_job_free(input chandle job);

  import "DPI-C" function int jrb_shot_seq(input chandle job);
  import "DPI-C" function int jrb_shot_len_idx(input chandle job);
  import "DPI-C" function int jrb_shot_length(input chandle job);
  import "DPI-C" function int jrb_shot_num(input chandle job);
  import "DPI-C" function int jrb_shot_last_blk(input chandle job);
  import "DPI-C" function int jrb_shot_last_job(input chandle job);
  import "DPI-C" function int jrb_shot_ncliff(
    input chandle job,
    input int group
  );
  import "DPI-C" function int jrb_shot_cliff(
    input chandle job,
    input int group,
    input int i
  );
  import "DPI-C" function int jrb_shot_recovery(
    input chandle job,
    input int group
  );
  import "DPI-C" function int jrb_shot_beats(input chandle job);
  import "DPI-C" function longint jrb_shot_beat(
    input chandle job,
    input int t
  );
  import "DPI-C" function int jrb_shot_tuser(
    input chandle job,
    input int t
  );
  import "DPI-C" function int jrb_shot_tlast(
    input chandle job,
    input int t
  );
  import "DPI-C" function longint jrb_reset_beat(
    input chandle job,
    input int invalid,
    input int states
  );

  // RESULT RECORDS
  import "DPI-C" function void jrb_shot_result(
    input chandle job,
    input int invalid,
    input int states
  );
  import "DPI-C" function void jrb_job_abort(input chandle job);
  import "DPI-C" function int jrb_rec_pending(input chandle job);
  import "DPI-C" function longint jrb_rec_pop(
    input chandle job,
    output int last
  );
  import "DPI-C" function longint jrb_jobend_beat(
    input int job_id,
    input int status,
    input longint shots
  );

  // SELF-CHECKS
  import "DPI-C" function int jrb_selftest(input int level);
  import "DPI-C" function int jrb_check_c1_tables(
    input int a,
    input int b,
    input int mul,
    input int inv,
    input int dec
  );

endpackage
