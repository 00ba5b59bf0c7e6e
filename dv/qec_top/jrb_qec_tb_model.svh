// MODEL CALLS
  chandle handle;

  function automatic void model_create();
    handle = jrb_qec_model_dpi::qm_dpi_create(D);
  endfunction
  function automatic void model_reset();
    jrb_qec_model_dpi::qm_dpi_reset(handle);
  endfunction
  function automatic void model_clear();
    jrb_qec_model_dpi::qm_dpi_clear(handle);
  endfunction
  function automatic void model_config(bit random_x, bit random_z);
    jrb_qec_model_dpi::qm_dpi_config(handle, random_x, random_z);
  endfunction
  function automatic void model_syndrome(logic [2*S-1:0] data, logic [SYN_USER_W-1:0] user);
    bit [47:0] outcomes;
    outcomes = 48'(data);
    jrb_qec_model_dpi::qm_dpi_syndrome(handle, outcomes, user[SYN_FIRST], user[SYN_FINAL],
                                        user[SYN_PERFECT], user[SYN_X_VALID], user[SYN_Z_VALID]);
  endfunction
  function automatic bit model_commit_next(int t, output int unsigned round, output mask_t bits);
    bit [48:0] row;
    int found;
    found = jrb_qec_model_dpi::qm_dpi_commit_next(handle, t, round, row);
    bits = mask_t'(row);
    return found != 0;
  endfunction
  function automatic void model_op(logic [OP_W-1:0] data);
    jrb_qec_model_dpi::qm_dpi_op(handle, data);
  endfunction
  function automatic bit model_forward_next(output logic [OP_W-1:0] data, output int user);
    longint unsigned op;
    int found;
    found = jrb_qec_model_dpi::qm_dpi_forward_next(handle, op, user);
    data = op;
    return found != 0;
  endfunction
  function automatic void model_outcome(bit raw);
    jrb_qec_model_dpi::qm_dpi_outcome(handle, raw);
  endfunction
  function automatic bit model_meas_next(output logic [MEAS_W-1:0] data);
    int unsigned word;
    int found;
    found = jrb_qec_model_dpi::qm_dpi_meas_next(handle, word);
    data = word;
    return found != 0;
  endfunction
  function automatic void model_frame(output mask_t x_bits, output mask_t z_bits);
    longint unsigned x, z;
    jrb_qec_model_dpi::qm_dpi_frame(handle, x, z);
    x_bits = x;
    z_bits = z;
  endfunction
  function automatic longint model_err_count(int i);
    return jrb_qec_model_dpi::qm_dpi_err_count(handle, i);
  endfunction
  function automatic longint model_discards();
    return jrb_qec_model_dpi::qm_dpi_discards(handle);
  endfunction
  function automatic longint model_rounds();
    return jrb_qec_model_dpi::qm_dpi_rounds(handle);
  endfunction
  function automatic longint model_streams_done();
    return jrb_qec_model_dpi::qm_dpi_streams_done(handle);
  endfunction
  function automatic bit model_window_next(int t, output int rows, output int defects,
                                           output int passes);
    int down_edge, up_edge, found;
    bit [335:0] bits;
    found = jrb_qec_model_dpi::qm_dpi_window_next(handle, t, rows, down_edge, up_edge, bits,
                                                  passes);
    defects = $countones(bits);
    return found != 0;
  endfunction
  function automatic longint model_defects(int t);
    return jrb_qec_model_dpi::qm_dpi_defects(handle, t);
  endfunction
  function automatic longint model_weight(int t);
    return jrb_qec_model_dpi::qm_dpi_weight(handle, t);
  endfunction
  function automatic longint model_windows(int t);
    return jrb_qec_model_dpi::qm_dpi_windows(handle, t);
  endfunction
  function automatic logic [31:0] model_frontier(int t);
    return jrb_qec_model_dpi::qm_dpi_frontier(handle, t);
  endfunction
  function automatic logic [31:0] model_round_next();
    return jrb_qec_model_dpi::qm_dpi_round_next(handle);
  endfunction
