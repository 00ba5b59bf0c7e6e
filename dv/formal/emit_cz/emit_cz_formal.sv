// Formal harness of the emitter timeline's CZ issue, with the op queue heads left free.
module emit_cz_formal
  import jrb_pkg::*;
(
`include "jrb_timeline_formal_ports.svh"
);

`include "jrb_timeline_formal_env.svh"

  // ENVIRONMENT
  // While a shot builds beats, its descriptor maps the enabled lanes one to one onto
  // physical slots, as the emitter builds it from a qubit map. A CZ that the timeline takes
  // from a queue has virtual Z 0 and names the physical slot of the pair's other lane, as
  // the pair expander writes it, and every other op names none.
  logic [NQ-1:0][QW-1:0] phys_of;  // physical slot of each lane
  logic [NQ-1:0][   3:0] slots_of;  // physical slots mapped to each lane

  always_comb begin
    phys_of  = '0;
    slots_of = '0;
    for (int q = 0; q < NQ; q++) begin
      if (head_phys_en[q]) begin
        phys_of[head_sel[q]]  = QW'(q);
        slots_of[head_sel[q]] = slots_of[head_sel[q]] + 4'd1;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      if (u_timeline.build && head_phys_en[q]) assume (head_lane_en[head_sel[q]]);
    end
    for (int l = 0; l < NQ; l++) begin
      if (u_timeline.build) assume (slots_of[l] == (head_lane_en[l] ? 4'd1 : 4'd0));
      if (lane_pop[l] && (lane_head[l].op == OP_CZ)) begin
        assume (lane_head[l].partner == phys_of[l^1]);
        assume (lane_head[l].vz == 2'd0);
      end
      if (lane_pop[l] && (lane_head[l].op != OP_CZ)) assume (lane_head[l].partner == '0);
    end
  end

  // LANE PAIRING
  // A lane issues a CZ only in the build where the other lane of its pair issues one.
  for (genvar l = 0; l < NQ; l++) begin : g_lane
    logic cz_pop;

    assign cz_pop = lane_pop[l] && (lane_head[l].op == OP_CZ);

    a_cz_together :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cz_pop || (lane_pop[l^1] && (lane_head[l^1].op == OP_CZ)));
  end

  // BEAT PAIRING
  // A CZ slot on the AWG names another slot that holds a CZ naming it back.
  beat_t beat;

  assign beat = tdata;

  for (genvar q = 0; q < NQ; q++) begin : g_slot
    a_cz_paired :
    assert property (@(posedge clk) disable iff (!rst_n)
        !tvalid || (beat[q].op != OP_CZ) || ((beat[q].partner != QW'(q))
        && (beat[beat[q].partner].op == OP_CZ) && (beat[beat[q].partner].partner == QW'(q))
        && (beat[q].vz == 2'd0)));
    a_partner_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !tvalid || (beat[q].op == OP_CZ) || (beat[q].partner == '0));
  end

endmodule
