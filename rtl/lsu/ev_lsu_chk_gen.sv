// Step generator of the page checker. A unit-stride access becomes one step
// at entry. A strided or segment access is walked one element (or segment) per
// step from its base, and an indexed one waits until it heads its pipe's
// dispatch queue, which gives its ID, reads its index rows as the scoreboard
// allows and adds each index to the base.
module ev_lsu_chk_gen
  import ev_pkg::*;
  import ev_lsu_chk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // instruction entry
    input logic                      start_i,
    input logic                      instr_store_i,
    input mem_mode_e                 instr_mode_i,
    input logic      [          2:0] instr_nf_i,
    input vsew_e                     instr_eew_i,
    input vsew_e                     instr_sew_i,
    input logic      [REG_IDX_W-1:0] instr_vs2_i,
    input logic                      instr_vm_i,
    input logic      [     VL_W-1:0] instr_evl_i,
    input logic      [ VSTART_W-1:0] instr_vstart_i,
    input logic      [     XLEN-1:0] instr_base_i,
    input logic      [     XLEN-1:0] instr_stride_i,

    // step stage occupancy, and the end of a walk by a fault
    input logic s1_valid_i,
    input logic s1_advance_i,
    input logic s2_valid_i,
    input logic kill_i,

    // indexed accesses: dispatch queue heads and index rows
    input logic                       ld_head_valid_i,
    input logic            [ID_W-1:0] ld_head_id_i,
    input logic                       st_head_valid_i,
    input logic            [ID_W-1:0] st_head_id_i,
    input logic                       ld_res_taken_i,
    input logic                       st_res_taken_i,
          ev_sb_if.unit               sb,
          ev_vrf_rd_if.src            idx_rd,

    output logic  step_valid_o,
    output step_t step_o,
    output logic  idle_o,
    output logic  idx_idle_o
);

  localparam int unsigned IDX_ROW_W = 4;
  localparam int unsigned BEAT_OFF_W = $clog2(ROW_BYTES);
  localparam int unsigned IDX_BYTE_W = 12;
  localparam int unsigned ROWQ_DEPTH = 2;
  localparam int unsigned ROWQ_CNT_W = $clog2(ROWQ_DEPTH + 1);

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_SCALE,
    GEN_RUN,
    GEN_WAIT,
    GEN_INDEX
  } gen_e;

  gen_e                 gen_state_q;
  ctx_t                 gen_ctx_q;
  logic  [ VADDR_W-1:0] gen_addr_q;
  logic  [    XLEN-1:0] gen_stride_q;
  logic  [   SEG_W-1:0] gen_bytes_q;
  logic  [    XLEN-1:0] gen_scale_q;
  logic  [VSTART_W-1:0] gen_bits_q;
  logic  [  ELEM_W-1:0] gen_elem_q;

  // Entry
  ctx_t                 in_ctx;
  logic                 in_indexed;
  vsew_e                in_data_eew;
  logic                 in_unit;
  logic                 in_empty;
  logic                 in_segment;
  logic  [   SEG_W-1:0] in_bytes;
  logic  [         3:0] in_fields;
  logic  [OFFSET_W-1:0] in_off_lo;
  logic  [OFFSET_W-1:0] in_off_hi;

  always_comb begin
    in_indexed = (instr_mode_i == MEM_IDX_UNO) | (instr_mode_i == MEM_IDX_ORD);
    in_data_eew = in_indexed ? instr_sew_i : instr_eew_i;
    in_ctx.store = instr_store_i;
    in_ctx.indexed = in_indexed;
    in_ctx.fof = (instr_mode_i == MEM_FOF);
    in_ctx.vm = instr_vm_i;
    in_ctx.eew = in_data_eew;
    in_ctx.nf = '0;
    in_ctx.vstart = instr_vstart_i;
    in_ctx.evl = instr_evl_i;
    // A unit-stride segment access is checked in one step with its segments as
    // elements, strided and indexed ones one segment per step
    in_segment = (instr_nf_i != '0) & (instr_mode_i != MEM_WHOLE);
    in_fields = in_segment ? {1'b0, instr_nf_i} + 4'd1 : 4'd1;
    in_bytes = SEG_W'(in_fields) << in_data_eew;
    in_unit = (instr_mode_i != MEM_STRIDED) & !in_indexed;
    if (in_unit & in_segment) in_ctx.nf = instr_nf_i;
    in_empty  = (VL_W'(instr_vstart_i) >= instr_evl_i);
    in_off_lo = (OFFSET_W'(instr_vstart_i) << instr_eew_i) * OFFSET_W'(in_fields);
    in_off_hi = ((OFFSET_W'(instr_evl_i) << instr_eew_i) * OFFSET_W'(in_fields)) - 1'b1;
  end

  // Element walk of strided and segment accesses
  logic gen_emit;
  logic gen_last;

  assign gen_emit = (gen_state_q == GEN_RUN) & (!s1_valid_i | s1_advance_i) & !kill_i;
  assign gen_last = (VL_W'(gen_elem_q) == gen_ctx_q.evl - 1'b1);

  // Index rows of an indexed access. The instruction takes its ID from the head
  // of its pipe's dispatch queue once every older check result of that pipe has
  // been taken, because the head is then this instruction.
  logic                   idx_store_q;
  vsew_e                  idx_eew_q;
  logic  [ REG_IDX_W-1:0] idx_vs2_q;
  logic  [      ID_W-1:0] idx_id_q;
  logic  [ IDX_ROW_W-1:0] idx_req_row_q;
  logic  [ IDX_ROW_W-1:0] idx_last_row_q;
  logic                   idx_req_more_q;
  logic  [ROWQ_CNT_W-1:0] idx_inflight_q;
  logic                   head_ok;
  logic                   idx_req;
  logic                   idx_req_fire;
  logic  [ ROW_IDX_W-1:0] idx_abs_row;

  assign head_ok = !s1_valid_i & !s2_valid_i & (idx_inflight_q == '0) &
      (idx_store_q ? (st_head_valid_i & st_res_taken_i) : (ld_head_valid_i & ld_res_taken_i));
  assign idx_abs_row = ROW_IDX_W'({idx_vs2_q, 1'b0}) + ROW_IDX_W'(idx_req_row_q);

  logic                  rowq_valid;
  logic [     ROW_W-1:0] rowq_head;
  logic                  rowq_pop;
  logic [ROWQ_CNT_W-1:0] rowq_count;
  logic                  rowq_unused_ready;

  assign idx_req = (gen_state_q == GEN_INDEX) & idx_req_more_q & !kill_i &
      (ROW_LIM_W'(idx_abs_row) < sb.src_lim[idx_id_q][SRC_VS2]) &
      ((rowq_count + idx_inflight_q) < ROWQ_CNT_W'(ROWQ_DEPTH));
  assign idx_rd.req_valid = rst_ni & idx_req;
  assign idx_rd.req_id = idx_id_q;
  assign idx_rd.req_row = idx_abs_row;
  assign idx_req_fire = idx_rd.req_valid & idx_rd.req_ready;

  // Responses of a walk that a fault has ended are dropped
  ev_fifo #(
      .DEPTH (ROWQ_DEPTH),
      .data_t(logic [ROW_W-1:0])
  ) u_rowq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (kill_i),
      .push_valid_i(idx_rd.resp_valid & (gen_state_q == GEN_INDEX) & !kill_i),
      .push_ready_o(rowq_unused_ready),
      .push_data_i (idx_rd.resp_data),
      .pop_valid_o (rowq_valid),
      .pop_ready_i (rowq_pop),
      .pop_data_o  (rowq_head),
      .count_o     (rowq_count)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      idx_inflight_q <= '0;
      idx_req_more_q <= 1'b0;
      idx_req_row_q  <= '0;
    end else begin
      idx_inflight_q <= idx_inflight_q + ROWQ_CNT_W'(idx_req_fire) - ROWQ_CNT_W'(idx_rd.resp_valid);
      if (kill_i) begin
        idx_req_more_q <= 1'b0;
      end else if (start_i) begin
        idx_req_more_q <= 1'b1;
        idx_req_row_q  <= IDX_ROW_W'((IDX_BYTE_W'(instr_vstart_i) << instr_eew_i) >> BEAT_OFF_W);
      end else if (idx_req_fire) begin
        idx_req_row_q <= idx_req_row_q + 1'b1;
        if (idx_req_row_q == idx_last_row_q) idx_req_more_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      idx_store_q <= instr_store_i;
      idx_eew_q <= instr_eew_i;
      idx_vs2_q <= instr_vs2_i;
      idx_last_row_q <= IDX_ROW_W'(((IDX_BYTE_W'(instr_evl_i) << instr_eew_i) - 1'b1) >>
                                   BEAT_OFF_W);
    end
    if (gen_state_q == GEN_WAIT) idx_id_q <= idx_store_q ? st_head_id_i : ld_head_id_i;
  end

  // Index pick: one element per cycle out of the head row, zero-extended, with
  // the offset of its last byte added ahead of the base
  logic                  pick_valid_q;
  logic [    ELEM_W-1:0] pick_elem_q;
  logic [      XLEN-1:0] pick_lo_q;
  logic [      XLEN-1:0] pick_hi_q;
  logic [    ELEM_W-1:0] walk_elem_q;
  logic                  walk_more_q;
  logic                  pick_take;
  logic                  idx_emit;
  logic                  idx_last;
  logic [BEAT_OFF_W-1:0] walk_byte;
  logic [BEAT_OFF_W-1:0] walk_next_byte;
  logic [      XLEN-1:0] pick_value;
  logic                  walk_last;

  assign idx_emit = (gen_state_q == GEN_INDEX) & pick_valid_q & (!s1_valid_i | s1_advance_i) & !kill_i;
  assign idx_last = (VL_W'(pick_elem_q) == gen_ctx_q.evl - 1'b1);
  assign walk_byte = BEAT_OFF_W'(walk_elem_q) << idx_eew_q;
  assign walk_next_byte = walk_byte + (BEAT_OFF_W'(1) << idx_eew_q);
  assign walk_last = (VL_W'(walk_elem_q) == gen_ctx_q.evl - 1'b1);
  assign pick_take = (gen_state_q == GEN_INDEX) & walk_more_q & rowq_valid & !kill_i &
      (!pick_valid_q | idx_emit);
  assign rowq_pop = pick_take & (walk_last | (walk_next_byte == '0));

  always_comb begin
    logic [XLEN-1:0] word;
    word = XLEN'(rowq_head >> {walk_byte, 3'b000});
    unique case (idx_eew_q)
      SEW_8:   pick_value = XLEN'(word[7:0]);
      SEW_16:  pick_value = XLEN'(word[15:0]);
      SEW_32:  pick_value = XLEN'(word[31:0]);
      default: pick_value = word;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      walk_more_q  <= 1'b0;
    end else if (kill_i) begin
      pick_valid_q <= 1'b0;
      walk_more_q  <= 1'b0;
    end else begin
      if (start_i) walk_more_q <= in_indexed & !in_empty;
      else if (pick_take && walk_last) walk_more_q <= 1'b0;
      if (pick_take) pick_valid_q <= 1'b1;
      else if (idx_emit) pick_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) walk_elem_q <= instr_vstart_i;
    else if (pick_take) walk_elem_q <= walk_elem_q + 1'b1;
    if (pick_take) begin
      pick_elem_q <= walk_elem_q;
      pick_lo_q   <= pick_value;
      pick_hi_q   <= pick_value + XLEN'(gen_bytes_q - 1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gen_state_q <= GEN_IDLE;
    end else if (kill_i) begin
      gen_state_q <= GEN_IDLE;
    end else if (start_i) begin
      if (!in_unit && !in_empty) begin
        if (in_indexed) gen_state_q <= GEN_WAIT;
        else gen_state_q <= (instr_vstart_i != '0) ? GEN_SCALE : GEN_RUN;
      end
    end else if (gen_state_q == GEN_SCALE) begin
      if ((gen_bits_q >> 1) == '0) gen_state_q <= GEN_RUN;
    end else if (gen_state_q == GEN_WAIT) begin
      if (head_ok) gen_state_q <= GEN_INDEX;
    end else if (idx_emit && idx_last) begin
      gen_state_q <= GEN_IDLE;
    end else if (gen_emit && gen_last) begin
      gen_state_q <= GEN_IDLE;
    end
  end

  // The start address base + vstart * stride is built by shift and add, one
  // bit of vstart per cycle, because a resumed strided access is rare
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      gen_ctx_q <= in_ctx;
      gen_addr_q <= instr_base_i;
      gen_stride_q <= (instr_mode_i == MEM_STRIDED) ? instr_stride_i : XLEN'(in_bytes);
      gen_scale_q <= (instr_mode_i == MEM_STRIDED) ? instr_stride_i : XLEN'(in_bytes);
      gen_bytes_q <= in_bytes;
      gen_bits_q <= instr_vstart_i;
      gen_elem_q <= instr_vstart_i;
    end else if (gen_state_q == GEN_SCALE) begin
      if (gen_bits_q[0]) gen_addr_q <= gen_addr_q + gen_scale_q;
      gen_scale_q <= gen_scale_q << 1;
      gen_bits_q  <= gen_bits_q >> 1;
    end else if (gen_emit) begin
      gen_addr_q <= gen_addr_q + gen_stride_q;
      gen_elem_q <= gen_elem_q + 1'b1;
    end
  end

  // Next step
  always_comb begin
    step_o = '0;
    step_valid_o = 1'b0;
    if (start_i && (in_unit || in_empty)) begin
      step_valid_o = 1'b1;
      step_o.ctx = in_ctx;
      step_o.first = 1'b1;
      step_o.last = 1'b1;
      step_o.empty = in_empty;
      step_o.lo = instr_base_i + VADDR_W'(in_off_lo);
      step_o.hi = instr_base_i + VADDR_W'(in_off_hi);
      step_o.base_low = instr_base_i[OFFSET_W-1:0];
      step_o.elem = instr_vstart_i;
    end else if (gen_emit) begin
      step_valid_o = 1'b1;
      step_o.ctx = gen_ctx_q;
      step_o.one_element = 1'b1;
      step_o.first = (gen_elem_q == gen_ctx_q.vstart);
      step_o.last = gen_last;
      step_o.lo = gen_addr_q;
      step_o.hi = gen_addr_q + VADDR_W'(gen_bytes_q - 1'b1);
      step_o.base_low = gen_addr_q[OFFSET_W-1:0];
      step_o.elem = gen_elem_q;
    end else if (idx_emit) begin
      step_valid_o = 1'b1;
      step_o.ctx = gen_ctx_q;
      step_o.one_element = 1'b1;
      step_o.first = (pick_elem_q == gen_ctx_q.vstart);
      step_o.last = idx_last;
      step_o.lo = gen_addr_q + pick_lo_q;
      step_o.hi = gen_addr_q + pick_hi_q;
      step_o.base_low = step_o.lo[OFFSET_W-1:0];
      step_o.elem = pick_elem_q;
    end
  end

  assign idle_o = gen_state_q == GEN_IDLE;
  assign idx_idle_o = idx_inflight_q == '0;

endmodule
