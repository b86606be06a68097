// Active elements of one lane word: body elements from vstart below vl whose
// mask bit is set or that are unmasked, with the byte enables they cover
module ev_elem_act
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input  logic [WORD_IDX_W-1:0] word_i,
    input  logic [           1:0] sew_i,
    input  logic [      VL_W-1:0] vl_i,
    input  logic [  VSTART_W-1:0] vstart_i,
    input  logic                  vm_i,
    input  logic [WORD_SLOTS-1:0] mask_i,
    output logic [WORD_SLOTS-1:0] active_o,
    output logic [LANE_BYTES-1:0] be_o
);

  logic [VL_W-1:0] first_elem;
  logic [VL_W-1:0] elem;
  logic [3:0] slots;

  assign first_elem = VL_W'(word_i) << (2'd3 - sew_i);
  assign slots = 4'd8 >> sew_i;

  always_comb begin
    for (int unsigned k = 0; k < WORD_SLOTS; k++) begin
      elem = first_elem | VL_W'(k);
      active_o[k] = (k < slots) & (elem >= VL_W'(vstart_i)) & (elem < vl_i) & (vm_i | mask_i[k]);
    end
    for (int unsigned b = 0; b < LANE_BYTES; b++) begin
      be_o[b] = active_o[3'(b)>>sew_i];
    end
  end

endmodule
