// Mask assembly of one lane unit. Mask bits arrive one source row per beat and
// are collected into the destination mask row they belong to. A row is handed
// to the mask writer when the beats move on to the next row and at the last
// beat, which closes the instruction. Each beat is registered at the port
// first, so the placement shifter starts from flops and not from the lanes.
module ev_perm_masm
  import ev_pkg::*;
  import ev_perm_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
           ev_mask_if.perm                              mask,
    input  logic           [NUM_IDS-1:0][ROW_IDX_W-1:0] dst_base_i,
    output logic                                        job_valid_o,
    output mask_job_t                                   job_o
);

  localparam int unsigned OFF_W = $clog2(MASK_BITS);
  localparam int unsigned ROW_OFF_W = $clog2(ROW_W);

  // Beat register
  logic beat_valid_q;
  logic [ID_W-1:0] beat_id_q;
  logic beat_last_q;
  logic [STEP_W-1:0] beat_step_q;
  // the beat's placement needs the two low bits of SEW only
  /* verilator lint_off UNUSEDSIGNAL */
  vsew_e beat_sew_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROW_ELEMS-1:0] beat_mask_bits_q;
  logic [ROW_ELEMS-1:0] beat_active_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_id_q <= '0;
      beat_last_q <= 1'b0;
      beat_step_q <= '0;
      beat_sew_q <= SEW_8;
      beat_mask_bits_q <= '0;
      beat_active_q <= '0;
    end else begin
      beat_valid_q <= mask.valid;
      if (mask.valid) begin
        beat_id_q <= mask.id;
        beat_last_q <= mask.last;
        beat_step_q <= mask.step;
        beat_sew_q <= mask.sew;
        beat_mask_bits_q <= mask.bits;
        beat_active_q <= mask.active;
      end
    end
  end

  // Open row
  logic open_q;
  logic [ID_W-1:0] id_q;
  logic half_q;
  logic [ROW_W-1:0] bits_q;
  logic [ROW_W-1:0] en_q;

  // Placement of this beat
  logic [OFF_W-1:0] offset;
  logic half;
  logic [ROW_ELEMS-1:0] keep;
  logic [ROW_W-1:0] beat_bits;
  logic [ROW_W-1:0] beat_en;

  always_comb begin
    offset = OFF_W'(beat_step_q) << (3'(ELEM_IDX_W) - {1'b0, beat_sew_q[1:0]});
    half = offset[OFF_W-1];
    keep = ROW_ELEMS'({ROW_ELEMS{1'b1}}) >> (ROW_ELEMS - (ROW_ELEMS >> beat_sew_q[1:0]));
    beat_bits = ROW_W'(beat_mask_bits_q & keep) << offset[ROW_OFF_W-1:0];
    beat_en = ROW_W'(beat_active_q & keep) << offset[ROW_OFF_W-1:0];
  end

  // A beat in a new row closes the open one
  logic move_on;
  logic [ROW_W-1:0] merged_bits;
  logic [ROW_W-1:0] merged_en;

  assign move_on = beat_valid_q && open_q && (half != half_q || beat_id_q != id_q);
  assign merged_bits = (open_q && !move_on) ? (bits_q | beat_bits) : beat_bits;
  assign merged_en = (open_q && !move_on) ? (en_q | beat_en) : beat_en;

  always_comb begin
    job_valid_o = rst_ni && (move_on || (beat_valid_q && beat_last_q));
    job_o = '0;
    if (move_on) begin
      job_o.id   = id_q;
      job_o.row  = dst_base_i[id_q] + ROW_IDX_W'(half_q);
      job_o.bits = bits_q;
      job_o.en   = en_q;
      job_o.last = 1'b0;
    end else begin
      job_o.id   = beat_id_q;
      job_o.row  = dst_base_i[beat_id_q] + ROW_IDX_W'(half);
      job_o.bits = merged_bits;
      job_o.en   = merged_en;
      job_o.last = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      id_q   <= '0;
      half_q <= 1'b0;
      bits_q <= '0;
      en_q   <= '0;
    end else if (beat_valid_q) begin
      open_q <= !beat_last_q;
      id_q   <= beat_id_q;
      half_q <= half;
      bits_q <= merged_bits;
      en_q   <= merged_en;
    end
  end

endmodule
