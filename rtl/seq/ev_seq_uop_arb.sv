// Micro-op channel arbiter. The lane unit sequencers' offer buffers share the
// lanes' micro-op channel; each cycle the first buffer head after the last one
// served goes, and only towards a unit whose operand queues in every lane had room
// in the cycle before. The pick works on flops only, so the channel leaves from
// flops and a short select. An offer that is not taken stays while its unit keeps
// room, and gives way to another unit once its unit's registered unit_ready falls.
module ev_seq_uop_arb
  import ev_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic         [NUM_LANE_UNITS-1:0] valid_i,
    input  lane_uop_t    [NUM_LANE_UNITS-1:0] uop_i,
    output logic         [NUM_LANE_UNITS-1:0] fire_o,
           ev_uop_if.seq                      uop
);

  logic [LANE_UNIT_W-1:0] first_q;
  logic [LANE_UNIT_W-1:0] held_sel_q;
  logic held_q;
  logic [NUM_LANE_UNITS-1:0] unit_ready_q;
  logic [NUM_LANE_UNITS-1:0] eligible;
  logic [LANE_UNIT_W-1:0] sel;
  logic any;

  // The lanes' unit_ready is taken a cycle late. A queue that filled in the cycle
  // before can turn an offer away once, and the offer then gives way.
  assign eligible = valid_i & unit_ready_q;

  always_comb begin
    sel = first_q;
    any = 1'b0;
    for (int unsigned i = NUM_LANE_UNITS; i > 0; i--) begin
      if (eligible[first_q+LANE_UNIT_W'(i-1)]) begin
        sel = first_q + LANE_UNIT_W'(i - 1);
        any = 1'b1;
      end
    end
    if (held_q && eligible[held_sel_q]) sel = held_sel_q;
  end

  assign uop.valid = rst_ni & any;
  assign uop.uop   = uop_i[sel];

  always_comb begin
    fire_o = '0;
    fire_o[sel] = any & uop.ready;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_q <= '0;
      held_q <= 1'b0;
      held_sel_q <= '0;
      unit_ready_q <= '0;
    end else begin
      unit_ready_q <= uop.unit_ready;
      held_q <= any & ~uop.ready;
      held_sel_q <= sel;
      if (any && uop.ready) first_q <= sel + 1'b1;
    end
  end

endmodule
