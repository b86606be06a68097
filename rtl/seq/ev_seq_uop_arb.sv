// Micro-op channel arbiter. The lane unit sequencers share the lanes' micro-op
// channel; each cycle the first ready sequencer after the last one served goes, and
// only towards a unit whose operand queues in every lane have room. An offer that
// was not taken is held until it is; a sequencer never withdraws an offer, because
// the scoreboard limits of a live instruction only grow.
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
  logic [NUM_LANE_UNITS-1:0] eligible;
  logic [LANE_UNIT_W-1:0] sel;
  logic any;

  assign eligible = valid_i & uop.unit_ready;

  always_comb begin
    sel = first_q;
    any = 1'b0;
    for (int unsigned i = NUM_LANE_UNITS; i > 0; i--) begin
      if (eligible[first_q+LANE_UNIT_W'(i-1)]) begin
        sel = first_q + LANE_UNIT_W'(i - 1);
        any = 1'b1;
      end
    end
    if (held_q) begin
      sel = held_sel_q;
      any = valid_i[held_sel_q];
    end
  end

  assign uop.valid = any;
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
    end else begin
      held_q <= any & ~uop.ready;
      held_sel_q <= sel;
      if (any && uop.ready) first_q <= sel + 1'b1;
    end
  end

endmodule
