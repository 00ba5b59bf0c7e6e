// Import declarations of the syndrome decoder's reference model.
package jrb_qec_model_dpi;

  // ONE WINDOW
  // defects bit r*S+s, corr bit r*D*D+q, carry bit s; returns the passes, -1 on bad arguments
  import "DPI-C" function int qm_dpi_decode_window(
    input int d,
    input int rows,
    input int down_edge,
    input int up_edge,
    input bit [335:0] defects,
    output bit [685:0] corr,
    output bit [23:0] carry
  );

  // The call above decodes on the X-type graph. This one takes the stabilizer type.
  import "DPI-C" function int qm_dpi_decode_window_type(
    input int d,
    input int stab_type,
    input int rows,
    input int down_edge,
    input int up_edge,
    input bit [335:0] defects,
    output bit [685:0] corr,
    output bit [23:0] carry
  );

  // GEOMETRY
  import "DPI-C" function int qm_stab_count(input int d);
  import "DPI-C" function int qm_stab_qubit(
    input int d,
    input int stab_type,
    input int s,
    input int k
  );
  import "DPI-C" function int qm_qubit_stab(
    input int d,
    input int stab_type,
    input int q,
    input int k
  );

  // THE BLOCK
  import "DPI-C" function chandle qm_dpi_create(input int d);
  import "DPI-C" function void qm_dpi_destroy(input chandle handle);
  import "DPI-C" function void qm_dpi_reset(input chandle handle);
  import "DPI-C" function void qm_dpi_clear(input chandle handle);
  import "DPI-C" function void qm_dpi_zero_counters(input chandle handle);
  import "DPI-C" function void qm_dpi_config(
    input chandle handle,
    input int random_x,
    input int random_z
  );

  // outcomes as the syndrome TDATA, X-type at bit s and Z-type at bit S+s
  import "DPI-C" function void qm_dpi_syndrome(
    input chandle handle,
    input bit [47:0] outcomes,
    input int first,
    input int final_beat,
    input int perfect,
    input int x_valid,
    input int z_valid
  );

  // committed rows and windows in push order; 0 when none is left
  import "DPI-C" function int qm_dpi_commit_next(
    input chandle handle,
    input int stab_type,
    output int unsigned round,
    output bit [48:0] bits
  );
  import "DPI-C" function int qm_dpi_window_next(
    input chandle handle,
    input int stab_type,
    output int rows,
    output int down_edge,
    output int up_edge,
    output bit [335:0] defects,
    output int passes
  );
  import "DPI-C" function int unsigned qm_dpi_frontier(
    input chandle handle,
    input int stab_type
  );
  import "DPI-C" function int unsigned qm_dpi_round_next(input chandle handle);

  // OPS AND OUTCOMES
  import "DPI-C" function void qm_dpi_op(
    input chandle handle,
    input longint unsigned op
  );
  // next beat to present on m_axis_op, 0 when not known yet; a measure reserves its slot
  import "DPI-C" function int qm_dpi_forward_next(
    input chandle handle,
    output longint unsigned op,
    output int user
  );
  import "DPI-C" function void qm_dpi_outcome(
    input chandle handle,
    input int raw
  );
  import "DPI-C" function int qm_dpi_meas_next(
    input chandle handle,
    output int unsigned data
  );

  // FRAME AND COUNTERS
  import "DPI-C" function void qm_dpi_frame(
    input chandle handle,
    output longint unsigned x_bits,
    output longint unsigned z_bits
  );
  import "DPI-C" function int unsigned qm_dpi_err_count(
    input chandle handle,
    input int err
  );
  import "DPI-C" function int unsigned qm_dpi_discards(input chandle handle);
  import "DPI-C" function int unsigned qm_dpi_rounds(input chandle handle);
  import "DPI-C" function int unsigned qm_dpi_streams_done(input chandle handle);
  import "DPI-C" function int unsigned qm_dpi_defects(
    input chandle handle,
    input int stab_type
  );
  import "DPI-C" function int unsigned qm_dpi_weight(
    input chandle handle,
    input int stab_type
  );
  import "DPI-C" function int unsigned qm_dpi_windows(
    input chandle handle,
    input int stab_type
  );

endpackage
