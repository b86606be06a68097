// Instruction table of one LSU pipe. An instruction is taken in program order
// once its check result and its order tag are there, prepared in one stage
// (group byte range, rows, virtual range) and held until the pipe retires it.
// The table also holds the physical ranges that the other pipe checks against.
module ev_lsu_itab
  import ev_pkg::*;
  import ev_lsu_pkg::*;
#(
    // unit-stride segment accesses move their range in bursts, as unit-stride ones
    parameter bit SEG_BURST = 1'b0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
           ev_mem_if.dst                mem,
           ev_chkres_if.dst             res,
    input  logic                        ord_valid_i,
    input  logic            [ORD_W-1:0] ord_other_i,
    output logic                        ord_pop_o,

    // entries in order from head to tail
    output lsu_instr_t                 entry_o[TAB_DEPTH],
    output logic       [TAB_PTR_W-1:0] head_o,
    output logic       [TAB_PTR_W-1:0] tail_o,
    output logic       [    ORD_W-1:0] taken_o,
    input  logic                       free_i,

    // data movement of an entry has finished (all R beats or all B responses)
    input logic                 complete_valid_i,
    input logic [TAB_IDX_W-1:0] complete_tab_i,

    // physical frame of a range segment, known once the address generator translates it
    input  logic                       frame_valid_i,
    input  logic       [TAB_IDX_W-1:0] frame_tab_i,
    input  logic                       frame_seg_i,
    input  logic                       frame_unused_i,
    input  logic       [  FRAME_W-1:0] frame_i,
    output lsu_range_t                 range_o       [TAB_DEPTH]
);

  // Take
  logic prep_valid_q;
  // Transfers and table entries are whole structs; each stage reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  mem_instr_t prep_instr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [VL_W-1:0] prep_limit_q;
  logic [VL_W-1:0] prep_split_q;
  logic prep_straddle_q;
  logic [ORD_W-1:0] prep_other_q;
  logic [TAB_PTR_W-1:0] head_q;
  logic [TAB_PTR_W-1:0] tail_q;
  logic [TAB_PTR_W-1:0] used_q;
  logic take;

  // Entries in the table or in the prepare stage, counted in a register so
  // that ready depends on no input and on no pointer arithmetic
  assign mem.ready = res.valid && ord_valid_i && (used_q < TAB_PTR_W'(TAB_DEPTH)) && rst_ni;
  assign take = mem.valid && mem.ready;
  assign res.ready = take;
  assign ord_pop_o = take;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      used_q <= '0;
      prep_valid_q <= 1'b0;
      prep_instr_q <= '0;
      prep_limit_q <= '0;
      prep_split_q <= '0;
      prep_straddle_q <= 1'b0;
      prep_other_q <= '0;
    end else begin
      prep_valid_q <= take;
      used_q <= used_q + TAB_PTR_W'(take) - TAB_PTR_W'(free_i);
      if (take) begin
        prep_instr_q <= mem.instr;
        prep_limit_q <= res.res.elem_limit;
        prep_split_q <= res.res.split_elem;
        prep_straddle_q <= res.res.split_straddle;
        prep_other_q <= ord_other_i;
      end
    end
  end

  // Prepare
  lsu_instr_t prep;
  lsu_range_t prep_range;

  always_comb begin
    logic signed [3:0] emul_log;
    logic [GRP_BYTE_W-1:0] hi_last;
    logic [VADDR_W-1:0] va_lo;
    logic [VADDR_W-1:0] va_last;
    logic [3:0] fields;
    logic [GRP_BYTE_W-1:0] range_lo;
    logic [GRP_BYTE_W-1:0] range_end;
    logic burst;
    logic [REL_ROW_W-1:0] groups;

    prep = '0;
    prep.id = prep_instr_q.id;
    // segment accesses walk their fields one piece at a time, like strided ones,
    // unless their range moves in bursts
    prep.seg = (prep_instr_q.nf != '0) && (prep_instr_q.mode != MEM_WHOLE);
    prep.nf = prep.seg ? prep_instr_q.nf : '0;
    prep.indexed = (prep_instr_q.mode == MEM_IDX_UNO) || (prep_instr_q.mode == MEM_IDX_ORD);
    burst = SEG_BURST && prep.seg &&
        ((prep_instr_q.mode == MEM_UNIT) || (prep_instr_q.mode == MEM_FOF));
    prep.strided = (prep_instr_q.mode == MEM_STRIDED) || (prep.seg && !burst) || prep.indexed;
    // the data of an indexed access is SEW wide, eew names the index width
    prep.eew = prep.indexed ? prep_instr_q.sew : prep_instr_q.eew;
    prep.vm = prep_instr_q.vm;
    prep.vstart = prep_instr_q.vstart;
    prep.limit = prep_limit_q;
    prep.split_elem = prep_split_q;
    prep.split_straddle = prep_straddle_q;
    prep.vd = prep_instr_q.vd;
    prep.stride = (prep_instr_q.mode == MEM_STRIDED) ? prep_instr_q.stride :
        XLEN'({1'b0, prep.nf} + 4'd1) << prep.eew;
    prep.other_before = prep_other_q;

    prep.empty = (VL_W'(prep_instr_q.vstart) >= prep_limit_q);

    // group rows: 2 * EMUL registers, at least one register
    emul_log = 4'(signed'({1'b0, prep_instr_q.vlmul})) + 4'(signed'({2'b00, prep.eew[1:0]}))
        - 4'(signed'({2'b00, prep_instr_q.sew[1:0]}));
    if (prep_instr_q.vlmul[2]) begin
      emul_log = emul_log - 4'sd8;
    end
    if (emul_log <= 4'sd0) begin
      prep.field_shift = FIELD_SHIFT_W'(1);
    end else begin
      prep.field_shift = FIELD_SHIFT_W'(1) + FIELD_SHIFT_W'(emul_log[1:0]);
    end
    prep.rows = REL_ROW_W'((5'd1 << prep.field_shift) * ({2'b00, prep.nf} + 5'd1));
    // whole-register and mask accesses size their group from nf and one register
    if (prep_instr_q.mode == MEM_WHOLE) begin
      prep.rows = REL_ROW_W'(ROWS_PER_REG) * (REL_ROW_W'(prep_instr_q.nf) + 1'b1);
    end else if (prep_instr_q.mode == MEM_MASK) begin
      prep.rows = REL_ROW_W'(ROWS_PER_REG);
    end

    prep.lo_byte = GRP_BYTE_W'(prep_instr_q.vstart) << prep.eew;
    prep.hi_byte = GRP_BYTE_W'(prep_limit_q) << prep.eew;
    hi_last = prep.hi_byte - GRP_BYTE_W'(1);
    prep.last_row = REL_ROW_W'(hi_last >> BEAT_OFF_W);
    // the memory range of a burst segment access holds every field of its segments
    fields = burst ? {1'b0, prep.nf} + 4'd1 : 4'd1;
    range_lo = prep.lo_byte * GRP_BYTE_W'(fields);
    range_end = prep.hi_byte * GRP_BYTE_W'(fields);
    va_lo = prep_instr_q.base + VADDR_W'(range_lo);
    va_last = prep_instr_q.base + VADDR_W'(range_end - GRP_BYTE_W'(1));
    prep.first_va = prep.strided ? prep_instr_q.base : va_lo;
    prep.base_off = prep_instr_q.base[PAGE_OFFSET_W-1:0];
    prep.last_off = va_last[PAGE_OFFSET_W:0];
    prep.stream_first = REL_ROW_W'(range_lo >> BEAT_OFF_W);
    prep.stream_last = REL_ROW_W'((range_end - GRP_BYTE_W'(1)) >> BEAT_OFF_W);
    groups = prep.last_row - first_row(prep.lo_byte) + 1'b1;
    if (prep.empty) begin
      prep.reads = '0;
    end else if (burst) begin
      // every field row of every group the range touches
      prep.reads = SEQ_W'(groups) * SEQ_W'({1'b0, prep.nf} + 4'd1);
    end else if (prep.seg) begin
      prep.reads = SEQ_W'(prep_limit_q - VL_W'(prep_instr_q.vstart)) * SEQ_W'({1'b0, prep.nf} + 4'd1);
    end else begin
      prep.reads = SEQ_W'(prep.last_row - first_row(prep.lo_byte)) + 1'b1;
    end

    // ranges of a unit-stride access: at most two 4 KiB frames
    prep_range = '0;
    prep_range.active = !prep.empty;
    prep_range.all_mem = prep.strided;
    prep_range.order = taken_o;
    prep_range.seg_used[0] = 1'b1;
    prep_range.seg_lo[0] = va_lo[PAGE_OFFSET_W-1:0];
    prep_range.seg_hi[0] = va_last[PAGE_OFFSET_W-1:0];
    if (va_lo[VADDR_W-1:PAGE_OFFSET_W] != va_last[VADDR_W-1:PAGE_OFFSET_W]) begin
      prep_range.seg_hi[0]   = '1;
      prep_range.seg_used[1] = 1'b1;
      prep_range.seg_lo[1]   = '0;
      prep_range.seg_hi[1]   = va_last[PAGE_OFFSET_W-1:0];
    end
  end

  // Table
  lsu_instr_t entry_q[TAB_DEPTH];
  lsu_range_t range_q[TAB_DEPTH];
  logic [TAB_DEPTH-1:0] complete_q;
  logic [ORD_W-1:0] taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      taken_q <= '0;
      complete_q <= '0;
      for (int i = 0; i < TAB_DEPTH; i++) begin
        range_q[i] <= '0;
      end
    end else begin
      if (prep_valid_q) begin
        range_q[tail_q[TAB_IDX_W-1:0]] <= prep_range;
        complete_q[tail_q[TAB_IDX_W-1:0]] <= 1'b0;
        tail_q <= tail_q + 1'b1;
        taken_q <= taken_q + 1'b1;
      end
      if (free_i) begin
        head_q <= head_q + 1'b1;
      end
      if (complete_valid_i) begin
        complete_q[complete_tab_i] <= 1'b1;
      end
      if (frame_valid_i) begin
        range_q[frame_tab_i].seg_known[frame_seg_i] <= 1'b1;
        range_q[frame_tab_i].seg_frame[frame_seg_i] <= frame_i;
        if (frame_unused_i) range_q[frame_tab_i].seg_used[frame_seg_i] <= 1'b0;
      end
    end
  end

  // A record is acted on only while it is live, so the records need no reset
  always_ff @(posedge clk_i) begin
    if (prep_valid_q) entry_q[tail_q[TAB_IDX_W-1:0]] <= prep;
  end

  // taken_o counts instructions whose range is visible to the other pipe
  assign taken_o = taken_q;
  assign head_o  = head_q;
  assign tail_o  = tail_q;

  for (genvar i = 0; i < TAB_DEPTH; i++) begin : g_out
    logic live;
    logic [TAB_IDX_W-1:0] age;
    logic [TAB_PTR_W-1:0] count;
    assign age = TAB_IDX_W'(i) - head_q[TAB_IDX_W-1:0];
    assign count = tail_q - head_q;
    assign live = TAB_PTR_W'(age) < count;
    assign entry_o[i] = entry_q[i];
    always_comb begin
      range_o[i] = range_q[i];
      range_o[i].active = range_q[i].active && live && !complete_q[i];
    end
  end

endmodule
