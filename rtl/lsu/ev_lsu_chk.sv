// Page checker of the LSU. Each memory instruction is split at entry into steps
// of at most two 4 KiB pages (the whole access for unit-stride, one element or
// segment otherwise), and both pages of a step are looked up in the micro-TLB in
// one cycle, with the MMU asked on a miss. The first faulting element in element
// order gives the answer, which for a masked instruction waits for v0. Page
// visits below the fault go to the buffer of the instruction's pipe, followed by
// the element limit. An indexed access waits until it heads its pipe's dispatch
// queue, which gives its ID, reads its index rows as the scoreboard allows and
// walks its elements like a strided one, passing every element address on.
module ev_lsu_chk
  import ev_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
          ev_mem_if.dst               chk,
          ev_ans_if.lsu               ans,
    input logic            [VLEN-1:0] v0_i,
          ev_mmu_if.lsu               mmu,
          ev_xlat_if.src              ld_xlat,
          ev_chkres_if.src            ld_res,
          ev_xlat_if.src              st_xlat,
          ev_chkres_if.src            st_res,
    input logic                       ld_retire_i,
    input logic                       st_retire_i,

    // indexed accesses: dispatch queue heads, index rows and element addresses
    input  logic                          ld_head_valid_i,
    input  logic            [   ID_W-1:0] ld_head_id_i,
    input  logic                          st_head_valid_i,
    input  logic            [   ID_W-1:0] st_head_id_i,
           ev_sb_if.unit                  sb,
           ev_vrf_rd_if.src               idx_rd,
    output logic                          ld_addr_valid_o,
    output logic            [VADDR_W-1:0] ld_addr_o,
    input  logic                          ld_addr_ready_i,
    output logic                          st_addr_valid_o,
    output logic            [VADDR_W-1:0] st_addr_o,
    input  logic                          st_addr_ready_i
);

  localparam int unsigned PAGE_W = VADDR_W - PAGE_OFFSET_W;
  localparam int unsigned ELEM_W = VSTART_W;
  localparam int unsigned UTLB_IDX_W = $clog2(UTLB_ENTRIES);
  localparam int unsigned OFFSET_W = 14;
  localparam int unsigned SEG_W = 7;
  localparam int unsigned SV39_TOP = 38;
  localparam int unsigned LEVEL_W = 9;
  localparam int unsigned PAGE_A = 0;
  localparam int unsigned PAGE_B = 1;
  localparam int unsigned IDX_ROW_W = 4;
  localparam int unsigned BEAT_OFF_W = $clog2(ROW_BYTES);
  localparam int unsigned IDX_BYTE_W = 12;
  localparam int unsigned ROWQ_DEPTH = 2;
  localparam int unsigned ROWQ_CNT_W = $clog2(ROWQ_DEPTH + 1);
  localparam int unsigned QUOT_IN_W = 10;
  localparam int unsigned RECIP_W = 14;
  localparam int unsigned RECIP_SHIFT = 13;

  typedef struct packed {
    logic                store;
    logic                indexed;
    logic                fof;
    logic                vm;
    vsew_e               eew;
    logic [2:0]          nf;
    logic [VSTART_W-1:0] vstart;
    logic [VL_W-1:0]     evl;
  } ctx_t;

  typedef struct packed {
    ctx_t                ctx;
    logic                one_element;
    logic                first;
    logic                last;
    logic                empty;
    logic                answered;
    logic [VADDR_W-1:0]  lo;
    logic [VADDR_W-1:0]  hi;
    logic [OFFSET_W-1:0] base_low;
    logic [ELEM_W-1:0]   elem;
  } step_t;

  typedef enum logic [3:0] {
    PH_RESOLVE,
    PH_CHECK,
    PH_FFS_A,
    PH_FFS_B,
    PH_FFS_C,
    PH_DECIDE,
    PH_VADDR,
    PH_EMIT_A,
    PH_EMIT_B,
    PH_END
  } phase_e;

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_SCALE,
    GEN_RUN,
    GEN_WAIT,
    GEN_INDEX
  } gen_e;

  // Page helpers
  function automatic logic canonical(logic [VADDR_W-1:SV39_TOP] top);
    return (&top) | ~(|top);
  endfunction

  function automatic logic same_page(logic [PAGE_W-1:0] a, logic [PAGE_W-1:0] b,
                                     logic [PGSIZE_W-1:0] size);
    logic [PAGE_W-1:0] mask;
    mask = '1;
    if (size == PGSIZE_2M) mask[LEVEL_W-1:0] = '0;
    if (size == PGSIZE_1G) mask[2*LEVEL_W-1:0] = '0;
    return ((a ^ b) & mask) == '0;
  endfunction

  // Segment of a byte offset: x / (nf + 1) for x below 1024, by a multiply with
  // ceil(2^13 / (nf + 1)), which is exact over that range
  function automatic logic [QUOT_IN_W-1:0] per_segment(logic [QUOT_IN_W-1:0] x, logic [2:0] nf);
    logic [RECIP_W-1:0] recip;
    logic [QUOT_IN_W+RECIP_W-1:0] product;
    unique case (nf)
      3'd0: recip = RECIP_W'(8192);
      3'd1: recip = RECIP_W'(4096);
      3'd2: recip = RECIP_W'(2731);
      3'd3: recip = RECIP_W'(2048);
      3'd4: recip = RECIP_W'(1639);
      3'd5: recip = RECIP_W'(1366);
      3'd6: recip = RECIP_W'(1171);
      default: recip = RECIP_W'(1024);
    endcase
    product = (QUOT_IN_W + RECIP_W)'(x) * (QUOT_IN_W + RECIP_W)'(recip);
    return QUOT_IN_W'(product >> RECIP_SHIFT);
  endfunction

  function automatic logic [CAUSE_W-1:0] fault_cause(logic store, logic access);
    logic [CAUSE_W-1:0] cause;
    if (store) cause = access ? CAUSE_STORE_ACCESS : CAUSE_STORE_PAGE;
    else cause = access ? CAUSE_LOAD_ACCESS : CAUSE_LOAD_PAGE;
    return cause;
  endfunction

  // Interface signals
  logic                    chk_fire;
  logic                    ans_valid_q;
  mem_ans_t                ans_q;
  logic                    pending_q;
  logic                    flush_ack_q;
  logic                    flush_done_q;

  logic                    s1_valid_q;
  step_t                   s1_q;
  logic                    s1_advance;
  logic                    s1_load;
  step_t                   s1_next;

  gen_e                    gen_state_q;
  ctx_t                    gen_ctx_q;
  logic     [ VADDR_W-1:0] gen_addr_q;
  logic     [    XLEN-1:0] gen_stride_q;
  logic     [   SEG_W-1:0] gen_bytes_q;
  logic     [    XLEN-1:0] gen_scale_q;
  logic     [VSTART_W-1:0] gen_bits_q;
  logic     [  ELEM_W-1:0] gen_elem_q;

  logic                    s2_valid_q;
  logic                    s2_done;

  // Last faulting page of the instruction being checked
  logic                    known_valid_q;
  logic     [  PAGE_W-1:0] known_page_q;
  logic                    known_access_q;
  logic                    kill;

  // Entry
  assign chk.ready = rst_ni & !mmu.flush_req & !(pending_q & !ans_valid_q) &
      (gen_state_q == GEN_IDLE) & !s1_valid_q;
  assign chk_fire = chk.valid & chk.ready;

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
    in_indexed = (chk.instr.mode == MEM_IDX_UNO) | (chk.instr.mode == MEM_IDX_ORD);
    in_data_eew = in_indexed ? chk.instr.sew : chk.instr.eew;
    in_ctx.store = chk.instr.store;
    in_ctx.indexed = in_indexed;
    in_ctx.fof = (chk.instr.mode == MEM_FOF);
    in_ctx.vm = chk.instr.vm;
    in_ctx.eew = in_data_eew;
    in_ctx.nf = '0;
    in_ctx.vstart = chk.instr.vstart;
    in_ctx.evl = chk.instr.evl;
    // A unit-stride segment access is checked in one step with its segments as
    // elements, strided and indexed ones one segment per step
    in_segment = (chk.instr.nf != '0) & (chk.instr.mode != MEM_WHOLE);
    in_fields = in_segment ? {1'b0, chk.instr.nf} + 4'd1 : 4'd1;
    in_bytes = SEG_W'(in_fields) << in_data_eew;
    in_unit = (chk.instr.mode != MEM_STRIDED) & !in_indexed;
    if (in_unit & in_segment) in_ctx.nf = chk.instr.nf;
    in_empty = (VL_W'(chk.instr.vstart) >= chk.instr.evl);
    in_off_lo = (OFFSET_W'(chk.instr.vstart) << chk.instr.eew) * OFFSET_W'(in_fields);
    in_off_hi = ((OFFSET_W'(chk.instr.evl) << chk.instr.eew) * OFFSET_W'(in_fields)) - 1'b1;
  end

  // Element walk of strided and segment accesses
  logic gen_emit;
  logic gen_last;

  assign gen_emit = (gen_state_q == GEN_RUN) & (!s1_valid_q | s1_advance) & !kill;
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
  logic                   ld_res_taken;
  logic                   st_res_taken;

  assign head_ok = !s1_valid_q & !s2_valid_q & (idx_inflight_q == '0) &
      (idx_store_q ? (st_head_valid_i & st_res_taken) : (ld_head_valid_i & ld_res_taken));
  assign idx_abs_row = ROW_IDX_W'({idx_vs2_q, 1'b0}) + ROW_IDX_W'(idx_req_row_q);

  logic                  rowq_valid;
  logic [     ROW_W-1:0] rowq_head;
  logic                  rowq_pop;
  logic [ROWQ_CNT_W-1:0] rowq_count;
  logic                  rowq_unused_ready;

  assign idx_req = (gen_state_q == GEN_INDEX) & idx_req_more_q & !kill &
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
      .flush_i     (kill),
      .push_valid_i(idx_rd.resp_valid & (gen_state_q == GEN_INDEX) & !kill),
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
      if (kill) begin
        idx_req_more_q <= 1'b0;
      end else if (chk_fire) begin
        idx_req_more_q <= 1'b1;
        idx_req_row_q <= IDX_ROW_W'((IDX_BYTE_W'(chk.instr.vstart) << chk.instr.eew) >> BEAT_OFF_W);
      end else if (idx_req_fire) begin
        idx_req_row_q <= idx_req_row_q + 1'b1;
        if (idx_req_row_q == idx_last_row_q) idx_req_more_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_fire) begin
      idx_store_q <= chk.instr.store;
      idx_eew_q <= chk.instr.eew;
      idx_vs2_q <= chk.instr.vs2;
      idx_last_row_q <= IDX_ROW_W'(((IDX_BYTE_W'(chk.instr.evl) << chk.instr.eew) - 1'b1) >>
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

  assign idx_emit = (gen_state_q == GEN_INDEX) & pick_valid_q & (!s1_valid_q | s1_advance) & !kill;
  assign idx_last = (VL_W'(pick_elem_q) == gen_ctx_q.evl - 1'b1);
  assign walk_byte = BEAT_OFF_W'(walk_elem_q) << idx_eew_q;
  assign walk_next_byte = walk_byte + (BEAT_OFF_W'(1) << idx_eew_q);
  assign walk_last = (VL_W'(walk_elem_q) == gen_ctx_q.evl - 1'b1);
  assign pick_take = (gen_state_q == GEN_INDEX) & walk_more_q & rowq_valid & !kill &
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
    end else if (kill) begin
      pick_valid_q <= 1'b0;
      walk_more_q  <= 1'b0;
    end else begin
      if (chk_fire) walk_more_q <= in_indexed & !in_empty;
      else if (pick_take && walk_last) walk_more_q <= 1'b0;
      if (pick_take) pick_valid_q <= 1'b1;
      else if (idx_emit) pick_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_fire) walk_elem_q <= chk.instr.vstart;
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
    end else if (kill) begin
      gen_state_q <= GEN_IDLE;
    end else if (chk_fire) begin
      if (!in_unit && !in_empty) begin
        if (in_indexed) gen_state_q <= GEN_WAIT;
        else gen_state_q <= (chk.instr.vstart != '0) ? GEN_SCALE : GEN_RUN;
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
    if (chk_fire) begin
      gen_ctx_q <= in_ctx;
      gen_addr_q <= chk.instr.base;
      gen_stride_q <= (chk.instr.mode == MEM_STRIDED) ? chk.instr.stride : XLEN'(in_bytes);
      gen_scale_q <= (chk.instr.mode == MEM_STRIDED) ? chk.instr.stride : XLEN'(in_bytes);
      gen_bytes_q <= in_bytes;
      gen_bits_q <= chk.instr.vstart;
      gen_elem_q <= chk.instr.vstart;
    end else if (gen_state_q == GEN_SCALE) begin
      if (gen_bits_q[0]) gen_addr_q <= gen_addr_q + gen_scale_q;
      gen_scale_q <= gen_scale_q << 1;
      gen_bits_q  <= gen_bits_q >> 1;
    end else if (gen_emit) begin
      gen_addr_q <= gen_addr_q + gen_stride_q;
      gen_elem_q <= gen_elem_q + 1'b1;
    end
  end

  // Step register
  always_comb begin
    s1_next = '0;
    s1_load = 1'b0;
    if (chk_fire && (in_unit || in_empty)) begin
      s1_load = 1'b1;
      s1_next.ctx = in_ctx;
      s1_next.first = 1'b1;
      s1_next.last = 1'b1;
      s1_next.empty = in_empty;
      s1_next.lo = chk.instr.base + VADDR_W'(in_off_lo);
      s1_next.hi = chk.instr.base + VADDR_W'(in_off_hi);
      s1_next.base_low = chk.instr.base[OFFSET_W-1:0];
      s1_next.elem = chk.instr.vstart;
    end else if (gen_emit) begin
      s1_load = 1'b1;
      s1_next.ctx = gen_ctx_q;
      s1_next.one_element = 1'b1;
      s1_next.first = (gen_elem_q == gen_ctx_q.vstart);
      s1_next.last = gen_last;
      s1_next.lo = gen_addr_q;
      s1_next.hi = gen_addr_q + VADDR_W'(gen_bytes_q - 1'b1);
      s1_next.base_low = gen_addr_q[OFFSET_W-1:0];
      s1_next.elem = gen_elem_q;
    end else if (idx_emit) begin
      s1_load = 1'b1;
      s1_next.ctx = gen_ctx_q;
      s1_next.one_element = 1'b1;
      s1_next.first = (pick_elem_q == gen_ctx_q.vstart);
      s1_next.last = idx_last;
      s1_next.lo = gen_addr_q + pick_lo_q;
      s1_next.hi = gen_addr_q + pick_hi_q;
      s1_next.base_low = s1_next.lo[OFFSET_W-1:0];
      s1_next.elem = pick_elem_q;
    end
  end

  // Resolve stage
  phase_e                                  phase_q;
  // the step stage has used vstart up
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                                    s2_ctx_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    s2_last_q;
  logic                                    s2_answered_q;
  logic   [   VADDR_W-1:0]                 s2_lo_q;
  logic   [           1:0][    PAGE_W-1:0] s2_page_q;
  logic   [           1:0]                 s2_need_q;
  logic   [    ELEM_W-1:0]                 s2_ea_lo_q;
  logic   [    ELEM_W-1:0]                 s2_ea_hi_q;
  logic   [    ELEM_W-1:0]                 s2_eb_lo_q;
  logic   [    ELEM_W-1:0]                 s2_eb_hi_q;
  logic   [           1:0]                 pend_q;
  logic   [           1:0]                 upgrade_q;
  logic   [           1:0][UTLB_IDX_W-1:0] hit_idx_q;
  logic   [           1:0]                 fault_q;
  logic   [           1:0]                 access_q;
  logic   [           1:0][     PPN_W-1:0] ppn_q;
  logic   [           1:0][  PGSIZE_W-1:0] size_q;
  logic   [           1:0]                 any_q;
  logic   [           1:0][    ELEM_W-1:0] first_q;
  logic   [      VL_W-1:0]                 limit;
  logic                                    faulted_q;
  logic   [    ELEM_W-1:0]                 fault_elem_q;
  logic                                    fault_page_q;
  logic                                    fault_boundary_q;
  logic                                    v0_known_q;
  logic                                    req_wait_q;
  logic                                    req_page_q;

  // Lookup of both pages of the step
  logic   [           1:0][     VPN_W-1:0] tlb_vpn;
  logic   [           1:0]                 tlb_hit;
  logic   [           1:0][UTLB_IDX_W-1:0] tlb_hit_idx;
  logic   [           1:0][     PPN_W-1:0] tlb_ppn;
  logic   [           1:0][  PGSIZE_W-1:0] tlb_size;
  logic   [           1:0]                 tlb_read;
  logic   [           1:0]                 tlb_write;

  logic                                    tlb_fill;
  logic                                    tlb_fill_replace;
  logic   [UTLB_IDX_W-1:0]                 tlb_fill_idx;
  logic   [     VPN_W-1:0]                 tlb_fill_vpn;
  logic                                    tlb_flush;

  logic   [           1:0][    PAGE_W-1:0] s1_page;
  logic   [           1:0]                 s1_need;
  logic   [           1:0]                 s1_canon;
  logic   [           1:0]                 s1_perm;
  logic   [           1:0]                 s1_ok;
  logic                                    s1_all_ok;
  logic   [    ELEM_W-1:0]                 s1_ea_lo;
  logic   [    ELEM_W-1:0]                 s1_ea_hi;
  logic   [    ELEM_W-1:0]                 s1_eb_lo;
  logic   [    ELEM_W-1:0]                 s1_eb_hi;
  logic   [           1:0]                 s1_known;
  logic   [           1:0]                 s1_known_access;
  logic   [           1:0]                 s1_ask;
  logic   [           1:0]                 s1_reuse;
  logic   [           1:0]                 s1_recent_fault;
  logic   [           1:0]                 s1_recent_access;
  logic   [           1:0][     PPN_W-1:0] s1_recent_ppn;
  logic   [           1:0][  PGSIZE_W-1:0] s1_recent_size;

  assign s1_page[PAGE_A] = s1_q.lo[VADDR_W-1:PAGE_OFFSET_W];
  assign s1_page[PAGE_B] = s1_q.hi[VADDR_W-1:PAGE_OFFSET_W];
  assign tlb_vpn[PAGE_A] = s1_page[PAGE_A][VPN_W-1:0];
  assign tlb_vpn[PAGE_B] = s1_page[PAGE_B][VPN_W-1:0];

  always_comb begin
    logic [OFFSET_W-1:0] distance;
    logic [OFFSET_W-1:0] below;

    below = '0;

    s1_need[PAGE_A]  = !s1_q.empty;
    s1_need[PAGE_B]  = !s1_q.empty & (s1_page[PAGE_A] != s1_page[PAGE_B]);
    s1_canon[PAGE_A] = canonical(s1_q.lo[VADDR_W-1:SV39_TOP]);
    s1_canon[PAGE_B] = canonical(s1_q.hi[VADDR_W-1:SV39_TOP]);

    // The resolve stage still holds the outcome of the step before, which the
    // micro-TLB may since have evicted. A walk that is not indexed touches a
    // page only in consecutive steps, so taking the outcome from there asks
    // the MMU once per page of the instruction.
    for (int p = 0; p < 2; p++) begin
      s1_reuse[p] = 1'b0;
      s1_recent_fault[p] = 1'b0;
      s1_recent_access[p] = 1'b0;
      s1_recent_ppn[p] = '0;
      s1_recent_size[p] = PGSIZE_4K;
      for (int r = 0; r < 2; r++) begin
        if (!s1_q.first && s2_need_q[r] && same_page(s1_page[p], s2_page_q[r], size_q[r])) begin
          s1_reuse[p] = 1'b1;
          s1_recent_fault[p] = fault_q[r];
          s1_recent_access[p] = access_q[r];
          s1_recent_ppn[p] = ppn_q[r];
          s1_recent_size[p] = size_q[r];
        end
      end
    end

    for (int p = 0; p < 2; p++) begin
      s1_perm[p] = s1_q.ctx.store ? tlb_write[p] : tlb_read[p];
      s1_ok[p]   = s1_canon[p] & (s1_reuse[p] ? !s1_recent_fault[p] : tlb_hit[p] & s1_perm[p]);
    end
    s1_all_ok = (!s1_need[PAGE_A] | s1_ok[PAGE_A]) & (!s1_need[PAGE_B] | s1_ok[PAGE_B]);

    // A page that already faulted for this instruction is not asked for again
    for (int p = 0; p < 2; p++) begin
      s1_known[p] = s1_need[p] & s1_canon[p] & !s1_ok[p] &
          (s1_reuse[p] | (known_valid_q & (s1_page[p] == known_page_q)));
      s1_known_access[p] = s1_reuse[p] ? s1_recent_access[p] : known_access_q;
      s1_ask[p] = s1_need[p] & s1_canon[p] & !s1_ok[p] & !s1_known[p];
    end

    // Elements on each page. The page boundary lies at most 512 bytes above the base.
    distance = {s1_q.hi[PAGE_OFFSET_W+1:PAGE_OFFSET_W], PAGE_OFFSET_W'(0)} - s1_q.base_low;
    if (s1_q.one_element) begin
      s1_ea_lo = s1_q.elem;
      s1_ea_hi = s1_q.elem;
      s1_eb_lo = s1_q.elem;
      s1_eb_hi = s1_q.elem;
    end else begin
      s1_ea_lo = s1_q.ctx.vstart;
      s1_eb_hi = ELEM_W'(s1_q.ctx.evl - 1'b1);
      below = distance - 1'b1;
      s1_ea_hi = s1_need[PAGE_B] ?
          ELEM_W'(per_segment(QUOT_IN_W'(below >> s1_q.ctx.eew), s1_q.ctx.nf)) : s1_eb_hi;
      s1_eb_lo = ELEM_W'(per_segment(QUOT_IN_W'(distance >> s1_q.ctx.eew), s1_q.ctx.nf));
    end
  end

  ev_utlb #(
      .PORTS(2)
  ) u_utlb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_vpn_i  (tlb_vpn),
      .hit_o         (tlb_hit),
      .hit_idx_o     (tlb_hit_idx),
      .hit_ppn_o     (tlb_ppn),
      .hit_size_o    (tlb_size),
      .hit_read_o    (tlb_read),
      .hit_write_o   (tlb_write),
      .fill_i        (tlb_fill),
      .fill_replace_i(tlb_fill_replace),
      .fill_idx_i    (tlb_fill_idx),
      .fill_vpn_i    (tlb_fill_vpn),
      .fill_ppn_i    (mmu.resp_ppn),
      .fill_size_i   (mmu.resp_size),
      .fill_read_i   (mmu.resp_read),
      .fill_write_i  (mmu.resp_write),
      .flush_i       (tlb_flush)
  );

  // A step that is the last of its instruction and hits with permission on
  // every page is answered from the lookup. All earlier steps have passed the
  // resolve stage by the time the last one advances, so none of them faulted.
  logic s1_answer;

  assign s1_advance = s1_valid_q & (!s2_valid_q | s2_done);
  assign s1_answer = s1_valid_q & s1_q.last & !s1_q.answered & s1_all_ok &
      (s1_q.first | s1_advance);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (kill) begin
      s1_valid_q <= 1'b0;
    end else if (s1_load) begin
      s1_valid_q <= 1'b1;
    end else if (s1_advance) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_load) s1_q <= s1_next;
    else if (s1_answer) s1_q.answered <= 1'b1;
  end

  // Resolve stage
  logic              masked_known;
  logic              ffs_any;
  logic [ELEM_W-1:0] ffs_first;
  logic [ELEM_W-1:0] ffs_lo;
  logic [ELEM_W-1:0] ffs_hi;

  assign masked_known = !s2_ctx_q.vm & v0_known_q;
  assign limit = faulted_q ? VL_W'(fault_elem_q) : s2_ctx_q.evl;

  // MMU requests, one at a time, page A before page B
  logic req_fire;
  logic resp_fire;
  logic resp_fault;
  logic resp_covers_b;

  assign mmu.req_valid = rst_ni & s2_valid_q & (phase_q == PH_RESOLVE) & !req_wait_q & (|pend_q);
  assign mmu.req_vpn = pend_q[PAGE_A] ? s2_page_q[PAGE_A][VPN_W-1:0] : s2_page_q[PAGE_B][VPN_W-1:0];
  assign mmu.req_store = s2_ctx_q.store;
  assign req_fire = mmu.req_valid & mmu.req_ready;
  assign resp_fire = mmu.resp_valid & req_wait_q;
  assign resp_fault = mmu.resp_page_fault | mmu.resp_access_fault;
  // The page size of a fault response means nothing, so page B is then asked
  // for on its own
  assign resp_covers_b = (req_page_q == 1'(PAGE_A)) & pend_q[PAGE_B] & !resp_fault & same_page(
      s2_page_q[PAGE_A], s2_page_q[PAGE_B], mmu.resp_size
  );

  // Only pages with a usable permission are kept. The PPN and size of a fault
  // response mean nothing, so a fault response is never kept.
  assign tlb_fill = resp_fire & !resp_fault & (mmu.resp_read | mmu.resp_write);
  assign tlb_fill_replace = upgrade_q[req_page_q];
  assign tlb_fill_idx = hit_idx_q[req_page_q];
  assign tlb_fill_vpn = s2_page_q[req_page_q][VPN_W-1:0];

  // Page visits and the end of an instruction
  logic        visit;
  logic        visit_page;
  xlat_t       visit_xlat;
  logic        emit_stall;
  logic        out_idle;
  logic  [1:0] visit_need;
  logic        end_need;
  logic  [1:0] noacc;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      noacc[p] = masked_known & !(any_q[p] & (VL_W'(first_q[p]) < limit));
    end
    visit_need[PAGE_A] = s2_need_q[PAGE_A] & (VL_W'(s2_ea_lo_q) < limit);
    visit_need[PAGE_B] = s2_need_q[PAGE_B] & (VL_W'(s2_eb_lo_q) < limit);
    end_need = s2_last_q | faulted_q;

    visit = 1'b0;
    visit_page = 1'(PAGE_A);
    if (s2_valid_q && phase_q == PH_EMIT_A && visit_need[PAGE_A]) visit = 1'b1;
    if (s2_valid_q && phase_q == PH_EMIT_B) begin
      visit = 1'b1;
      visit_page = 1'(PAGE_B);
    end
    visit_xlat.ppn = ppn_q[visit_page];
    visit_xlat.size = size_q[visit_page];
    visit_xlat.no_access = noacc[visit_page];
  end

  // Phase sequence
  phase_e phase_next;
  logic s2_answer;
  logic s2_fault_answer;
  logic ffs_capture_a;
  logic ffs_capture_b;
  logic decide_fault;
  logic [ELEM_W-1:0] decide_elem;
  logic decide_page;
  logic decide_boundary;

  always_comb begin
    phase_next = phase_q;
    s2_done = 1'b0;
    s2_answer = 1'b0;
    s2_fault_answer = 1'b0;
    ffs_capture_a = 1'b0;
    ffs_capture_b = 1'b0;
    decide_fault = 1'b0;
    decide_elem = '0;
    decide_page = 1'(PAGE_A);
    decide_boundary = 1'b0;
    ffs_lo = s2_ea_lo_q;
    ffs_hi = s2_ea_hi_q;
    kill = 1'b0;
    if (s2_valid_q) begin
      unique case (phase_q)
        PH_RESOLVE: begin
          if (resp_fire && !(pend_q[PAGE_B] && req_page_q == 1'(PAGE_A) && !resp_covers_b)) begin
            phase_next = PH_CHECK;
          end
        end
        PH_CHECK: begin
          if (masked_known) begin
            phase_next = PH_FFS_A;
          end else if (!(|fault_q)) begin
            phase_next = PH_EMIT_A;
            s2_answer  = s2_last_q & !s2_answered_q;
          end else if (s2_ctx_q.vm) begin
            decide_fault = 1'b1;
            decide_page = fault_q[PAGE_A] ? 1'(PAGE_A) : 1'(PAGE_B);
            decide_elem = fault_q[PAGE_A] ? s2_ea_lo_q : s2_eb_lo_q;
            decide_boundary = !fault_q[PAGE_A];
            phase_next = PH_VADDR;
          end
        end
        PH_FFS_A: begin
          ffs_lo = s2_ea_lo_q;
          ffs_hi = s2_ea_hi_q;
          phase_next = PH_FFS_B;
        end
        PH_FFS_B: begin
          ffs_capture_a = 1'b1;
          ffs_lo = s2_eb_lo_q;
          ffs_hi = s2_eb_hi_q;
          phase_next = PH_FFS_C;
        end
        PH_FFS_C: begin
          ffs_capture_b = 1'b1;
          phase_next = PH_DECIDE;
        end
        PH_DECIDE: begin
          if (fault_q[PAGE_A] && any_q[PAGE_A]) begin
            decide_fault = 1'b1;
            decide_page  = 1'(PAGE_A);
            decide_elem  = first_q[PAGE_A];
          end else if (s2_need_q[PAGE_B] && fault_q[PAGE_B] && any_q[PAGE_B]) begin
            decide_fault = 1'b1;
            decide_page = 1'(PAGE_B);
            decide_elem = first_q[PAGE_B];
            decide_boundary = (first_q[PAGE_B] == s2_eb_lo_q);
          end
          if (decide_fault) begin
            phase_next = PH_VADDR;
          end else begin
            phase_next = PH_EMIT_A;
            s2_answer  = s2_last_q & !s2_answered_q;
          end
        end
        PH_VADDR: begin
          s2_fault_answer = 1'b1;
          kill = 1'b1;
          phase_next = PH_EMIT_A;
        end
        PH_EMIT_A: begin
          if (!emit_stall) begin
            if (visit_need[PAGE_B]) phase_next = PH_EMIT_B;
            else if (end_need) phase_next = PH_END;
            else s2_done = 1'b1;
          end
        end
        PH_EMIT_B: begin
          if (!emit_stall) begin
            if (end_need) phase_next = PH_END;
            else s2_done = 1'b1;
          end
        end
        PH_END: begin
          if (!emit_stall) s2_done = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // First active elements of both pages
  ev_lsu_chk_ffs u_ffs (
      .clk_i  (clk_i),
      .v0_i   (v0_i),
      .lo_i   (ffs_lo),
      .hi_i   (ffs_hi),
      .any_o  (ffs_any),
      .first_o(ffs_first)
  );

  // Resolve stage state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      phase_q <= PH_EMIT_A;
      req_wait_q <= 1'b0;
      faulted_q <= 1'b0;
      v0_known_q <= 1'b0;
    end else begin
      if (s1_advance) begin
        s2_valid_q <= 1'b1;
        if (|s1_ask) phase_q <= PH_RESOLVE;
        else if ((|(s1_need & ~s1_canon)) || (|s1_known) ||
                 (!s1_q.ctx.vm && v0_known_q && !s1_q.first)) begin
          phase_q <= PH_CHECK;
        end else phase_q <= PH_EMIT_A;
      end else if (s2_done) begin
        s2_valid_q <= 1'b0;
      end else begin
        phase_q <= phase_next;
      end

      if (req_fire) req_wait_q <= 1'b1;
      else if (resp_fire) req_wait_q <= 1'b0;

      // v0 is read from the cycle after v0_busy was seen low, which covers
      // the registered broadcast of the last v0 write
      if (s2_valid_q && phase_q == PH_CHECK && !s2_ctx_q.vm && (|fault_q) && !chk.v0_busy) begin
        v0_known_q <= 1'b1;
      end
      if (s2_valid_q && phase_q == PH_VADDR) faulted_q <= 1'b1;
      if (s2_done && end_need) begin
        faulted_q  <= 1'b0;
        v0_known_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_advance) begin
      s2_ctx_q <= s1_q.ctx;
      s2_last_q <= s1_q.last;
      s2_answered_q <= s1_q.answered | s1_answer;
      s2_lo_q <= s1_q.lo;
      s2_page_q <= s1_page;
      s2_need_q <= s1_need;
      s2_ea_lo_q <= s1_ea_lo;
      s2_ea_hi_q <= s1_ea_hi;
      s2_eb_lo_q <= s1_eb_lo;
      s2_eb_hi_q <= s1_eb_hi;
      for (int p = 0; p < 2; p++) begin
        pend_q[p] <= s1_ask[p];
        upgrade_q[p] <= tlb_hit[p];
        hit_idx_q[p] <= tlb_hit_idx[p];
        fault_q[p] <= (s1_need[p] & !s1_canon[p]) | s1_known[p];
        access_q[p] <= s1_known[p] & s1_known_access[p];
        if (!s1_canon[p]) begin
          ppn_q[p]  <= '0;
          size_q[p] <= PGSIZE_4K;
        end else if (s1_reuse[p]) begin
          ppn_q[p]  <= s1_recent_ppn[p];
          size_q[p] <= s1_recent_size[p];
        end else begin
          ppn_q[p]  <= tlb_ppn[p];
          size_q[p] <= tlb_size[p];
        end
        any_q[p]   <= 1'b0;
        first_q[p] <= '0;
      end
    end else begin
      if (resp_fire) begin
        for (int p = 0; p < 2; p++) begin
          if (req_page_q == 1'(p) || (p == PAGE_B && resp_covers_b)) begin
            pend_q[p] <= 1'b0;
            fault_q[p] <= resp_fault;
            access_q[p] <= mmu.resp_access_fault;
            ppn_q[p] <= resp_fault ? '0 : mmu.resp_ppn;
            size_q[p] <= resp_fault ? PGSIZE_4K : mmu.resp_size;
          end
        end
      end
      if (ffs_capture_a) begin
        any_q[PAGE_A]   <= ffs_any;
        first_q[PAGE_A] <= ffs_first;
      end
      if (ffs_capture_b) begin
        any_q[PAGE_B]   <= ffs_any & s2_need_q[PAGE_B];
        first_q[PAGE_B] <= ffs_first;
      end
      if (decide_fault) begin
        fault_elem_q <= decide_elem;
        fault_page_q <= decide_page;
        fault_boundary_q <= decide_boundary;
      end
    end
    if (req_fire) req_page_q <= !pend_q[PAGE_A];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      known_valid_q <= 1'b0;
    end else if (chk_fire) begin
      known_valid_q <= 1'b0;
    end else if (resp_fire && resp_fault) begin
      known_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_fire && resp_fault) begin
      known_page_q   <= s2_page_q[req_page_q];
      known_access_q <= mmu.resp_access_fault;
    end
  end

  // Answer
  logic [VADDR_W-1:0] fault_vaddr;
  logic [OFFSET_W-1:0] fault_elems;
  logic [OFFSET_W-1:0] fault_offset;

  // a unit-stride segment access counts whole segments from its first byte
  assign fault_elems = OFFSET_W'(fault_elem_q - s2_ea_lo_q);
  assign fault_offset = (fault_elems << s2_ctx_q.eew) * OFFSET_W'({1'b0, s2_ctx_q.nf} + 4'd1);
  assign fault_vaddr = fault_boundary_q ? {s2_page_q[PAGE_B], PAGE_OFFSET_W'(0)} :
      s2_lo_q + VADDR_W'(fault_offset);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ans_valid_q <= 1'b0;
      pending_q   <= 1'b0;
    end else begin
      ans_valid_q <= s1_answer | s2_answer | s2_fault_answer;
      if (chk_fire) pending_q <= 1'b1;
      else if (ans_valid_q) pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_fault_answer) begin
      ans_q.kind  <= (s2_ctx_q.fof && fault_elem_q != '0) ? RESP_TRIM : RESP_FAULT;
      ans_q.cause <= fault_cause(s2_ctx_q.store, access_q[fault_page_q]);
      ans_q.elem  <= fault_elem_q;
      ans_q.vaddr <= fault_vaddr;
    end else if (s1_answer || s2_answer) begin
      ans_q <= '{kind: RESP_NOFAULT, cause: '0, elem: '0, vaddr: '0};
    end
  end

  assign ans.valid = rst_ni & ans_valid_q;
  assign ans.ans   = ans_q;

  // Translation entries and check results
  ev_lsu_chk_out u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .visit_valid_i  (visit),
      .visit_page_i   (s2_page_q[visit_page]),
      .visit_xlat_i   (visit_xlat),
      .visit_store_i  (s2_ctx_q.store),
      .visit_addr_i   (s2_ctx_q.indexed && (visit_page == 1'(PAGE_A))),
      .visit_vaddr_i  (s2_lo_q),
      .end_valid_i    (s2_valid_q && phase_q == PH_END),
      .end_store_i    (s2_ctx_q.store),
      .end_limit_i    (limit),
      .stall_o        (emit_stall),
      .idle_o         (out_idle),
      .ld_xlat        (ld_xlat),
      .ld_res         (ld_res),
      .st_xlat        (st_xlat),
      .st_res         (st_res),
      .ld_retire_i    (ld_retire_i),
      .st_retire_i    (st_retire_i),
      .ld_addr_valid_o(ld_addr_valid_o),
      .ld_addr_o      (ld_addr_o),
      .ld_addr_ready_i(ld_addr_ready_i),
      .st_addr_valid_o(st_addr_valid_o),
      .st_addr_o      (st_addr_o),
      .st_addr_ready_i(st_addr_ready_i),
      .ld_res_taken_o (ld_res_taken),
      .st_res_taken_o (st_res_taken)
  );

  // Flush. flush_ack is a single-cycle pulse while flush_req is high. The
  // request is then ignored until it has been seen low, so a core that drops
  // it late still gets exactly one acknowledge.
  logic idle;

  assign idle = !pending_q & (gen_state_q == GEN_IDLE) & !s1_valid_q & !s2_valid_q &
      !req_wait_q & out_idle & (idx_inflight_q == '0);
  assign tlb_flush = mmu.flush_req & !flush_done_q & idle;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_ack_q  <= 1'b0;
      flush_done_q <= 1'b0;
    end else begin
      flush_ack_q <= tlb_flush;
      if (tlb_flush) flush_done_q <= 1'b1;
      else if (!mmu.flush_req) flush_done_q <= 1'b0;
    end
  end

  assign mmu.flush_ack = rst_ni & flush_ack_q;

endmodule
