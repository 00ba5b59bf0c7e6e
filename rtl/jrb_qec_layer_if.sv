// One record a syndrome round from the front end to the decoder of one type.
interface jrb_qec_layer_if #(
    parameter int unsigned S = 12
);
  import jrb_qec_pkg::*;

  logic valid;
  logic ready;
  logic [ROUND_W-1:0] round;
  logic layer;  // the round gives this type a layer
  logic [S-1:0] defects;  // detection events of the layer
  logic first;  // first layer of a stream whose first round of this type is random
  logic perfect;  // layer of a PERFECT final beat: no edges upward
  logic close_prev;  // the open stream ended before this round (FIRST inside a stream)
  logic close;  // the stream ends with this round

  modport front(
      output valid,
      input ready,
      output round,
      output layer,
      output defects,
      output first,
      output perfect,
      output close_prev,
      output close
  );
  modport dec(
      input valid,
      output ready,
      input round,
      input layer,
      input defects,
      input first,
      input perfect,
      input close_prev,
      input close
  );
endinterface
