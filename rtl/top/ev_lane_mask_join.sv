// Mask bits of one lane unit over the four lanes: lane 0 carries the timing and
// the fields, each lane's bits sit at their own element positions
module ev_lane_mask_join
  import ev_pkg::*;
(
    ev_mask_if.perm lane_mask[NUM_LANES],
    ev_mask_if.src  mask
);

  localparam int unsigned ROW_ELEMS = ROW_BYTES;

  logic [NUM_LANES-1:0][ROW_ELEMS-1:0] lane_bits;
  logic [NUM_LANES-1:0][ROW_ELEMS-1:0] lane_active;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_collect
    assign lane_bits[l]   = lane_mask[l].bits;
    assign lane_active[l] = lane_mask[l].active;
  end

  always_comb begin
    mask.valid = lane_mask[0].valid;
    mask.id = lane_mask[0].id;
    mask.last = lane_mask[0].last;
    mask.step = lane_mask[0].step;
    mask.sew = lane_mask[0].sew;
    mask.bits = '0;
    mask.active = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      mask.bits |= lane_bits[l];
      mask.active |= lane_active[l];
    end
  end

endmodule
