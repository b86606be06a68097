// Address generator of one LSU pipe. It walks the table entries in order and
// builds one transfer per cycle: a 64-byte block (one or two beats) of a
// unit-stride access, or one piece of a strided element (two pieces when the
// element crosses a 32-byte beat). A second stage tracks the page of the last
// translation, pops the next translation when a transfer leaves it and forms the
// physical address. Inactive strided elements only walk their pages. Indexed
// accesses walk like strided ones and take each element address from the
// page checker's address queue. A masked unit-stride access moves no beat on a
// page whose elements (bounded by the split of its check result) are all
// inactive in v0.
module ev_lsu_ag
  import ev_pkg::*;
  import ev_lsu_pkg::*;
#(
    parameter bit STORE = 1'b0
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input lsu_instr_t                    entry_i[TAB_DEPTH],
    input logic          [TAB_PTR_W-1:0] tail_i,
    input logic          [     VLEN-1:0] v0_i,
    input logic          [  NUM_IDS-1:0] v0_ok_i,
          ev_xlat_if.dst                 xlat,

    // element addresses of indexed accesses, from the page checker in element order
    input  logic               addr_valid_i,
    input  logic [VADDR_W-1:0] addr_i,
    output logic               addr_ready_o,

    // frame of a range segment for the instruction table
    output logic                 frame_valid_o,
    output logic [TAB_IDX_W-1:0] frame_tab_o,
    output logic                 frame_seg_o,
    output logic                 frame_unused_o,
    output logic [  FRAME_W-1:0] frame_o,

    // physical transfers in order
    output logic  out_valid_o,
    output xfer_t out_o,
    input  logic  out_ready_i
);

  localparam int unsigned MUL_CNT_W = $clog2(VSTART_W);
  localparam int unsigned BLOCK_CNT_W = PAGE_OFFSET_W - BLOCK_OFF_W + 2;

  typedef enum logic [1:0] {
    AG_IDLE,
    AG_MUL,
    AG_WALK,
    AG_MARK
  } ag_state_e;

  // Walk
  ag_state_e state_q;
  logic [TAB_PTR_W-1:0] ptr_q;
  logic [VADDR_W-1:0] addr_q;
  logic [VL_W-1:0] elem_q;
  logic [VADDR_W-1:0] field_addr_q;
  logic [2:0] field_q;
  logic [SEQ_W-1:0] seq_q;
  logic piece_q;
  logic first_q;
  logic seg_q;
  logic [BLOCK_CNT_W-1:0] blocks_q;
  logic [MUL_CNT_W-1:0] mul_q;

  // Transfers and table entries are whole structs; each stage reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_instr_t cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAB_IDX_W-1:0] cur_tab;
  assign cur_tab = ptr_q[TAB_IDX_W-1:0];
  assign cur = entry_i[cur_tab];

  logic s1_valid_q;
  xfer_t s1_q;
  logic s1_masked_q;
  logic [VSTART_W-1:0] s1_lo_q;
  logic [VSTART_W-1:0] s1_hi_q;
  logic s1_ready;

  logic emit;
  xfer_t piece;
  logic piece_last;

  // unit-stride block
  logic lo_touched;
  logic hi_touched;
  logic [VADDR_W-1:0] block_addr;

  // strided element piece
  logic field_last;
  logic [BEAT_OFF_W-1:0] elem_off;
  logic [PIECE_LEN_W-1:0] elem_end;
  logic [PIECE_LEN_W-1:0] elem_bytes;
  logic elem_split;
  logic [GRP_BYTE_W-1:0] grp_byte;
  logic [GRP_BYTE_W-1:0] piece_byte;
  logic [BEAT_OFF_W-1:0] mem_off;
  logic elem_active;

  always_comb begin
    piece = '0;
    piece.tab = cur_tab;
    piece.strided = cur.strided;
    piece_last = 1'b0;

    lo_touched = !(first_q && cur.first_va[BEAT_OFF_W]);
    hi_touched = !((blocks_q == '0) && !cur.last_off[BEAT_OFF_W]);
    block_addr = {addr_q[VADDR_W-1:BLOCK_OFF_W], !lo_touched, BEAT_OFF_W'(0)};

    elem_bytes = PIECE_LEN_W'(sew_bytes(cur.eew));
    elem_off = field_addr_q[BEAT_OFF_W-1:0];
    field_last = field_q == cur.nf;
    elem_end = PIECE_LEN_W'(elem_off) + elem_bytes;
    elem_split = elem_end > PIECE_LEN_W'(ROW_BYTES);
    grp_byte = GRP_BYTE_W'(elem_q) << cur.eew;
    elem_active = cur.vm || v0_i[elem_q[$clog2(VLEN)-1:0]];
    piece_byte = grp_byte;
    mem_off = elem_off;

    if (state_q == AG_MARK) begin
      piece.kind = XFER_MARKER;
      piece_last = 1'b1;
    end else if (!cur.strided) begin
      piece.kind = XFER_DATA;
      piece.two_beats = lo_touched && hi_touched;
      piece.addr = block_addr;
      piece.seg = seg_q;
      piece.row = REL_ROW_W'(block_addr[PAGE_OFFSET_W-1:BEAT_OFF_W] -
                             cur.base_off[PAGE_OFFSET_W-1:BEAT_OFF_W]);
      piece.rot = STORE ? BEAT_OFF_W'(-cur.base_off[BEAT_OFF_W-1:0]) : cur.base_off[BEAT_OFF_W-1:0];
      piece.start = '0;
      piece.len = PIECE_LEN_W'(ROW_BYTES);
      piece_last = blocks_q == '0;
      piece.first = first_q;
      piece.last = piece_last;
    end else begin
      piece.kind = elem_active ? XFER_DATA : XFER_SKIP;
      piece.two_beats = 1'b0;
      piece.addr = {field_addr_q[VADDR_W-1:BEAT_OFF_W], BEAT_OFF_W'(0)};
      piece.seq = seq_q;
      if (!piece_q) begin
        piece.len = elem_split ? PIECE_LEN_W'(ROW_BYTES) - PIECE_LEN_W'(elem_off) : elem_bytes;
      end else begin
        piece.addr = piece.addr + VADDR_W'(ROW_BYTES);
        piece.len = elem_end - PIECE_LEN_W'(ROW_BYTES);
        piece_byte = grp_byte + GRP_BYTE_W'(PIECE_LEN_W'(ROW_BYTES) - PIECE_LEN_W'(elem_off));
        mem_off = '0;
      end
      piece.row = REL_ROW_W'(piece_byte >> BEAT_OFF_W) + (REL_ROW_W'(field_q) << cur.field_shift);
      piece.start = piece_byte[BEAT_OFF_W-1:0];
      piece.rot = STORE ? piece_byte[BEAT_OFF_W-1:0] - mem_off : mem_off - piece_byte[BEAT_OFF_W-1:0];
      // a segment field takes its own store data read
      piece.pop_after = (piece_q || !elem_split) &&
          (cur.seg || ((grp_byte[BEAT_OFF_W-1:0] + BEAT_OFF_W'(elem_bytes)) == '0));
      piece_last = (piece_q || !elem_split) && field_last && (elem_q + 1'b1 == cur.limit);
    end
  end

  // Element bounds of the page a unit-stride block takes if it needs a new
  // translation. Every instruction takes its first translation with its first
  // block, and a later one can only be its second page.
  logic [VL_W-1:0] split_end;
  logic [VSTART_W-1:0] piece_lo;
  logic [VSTART_W-1:0] piece_hi;

  always_comb begin
    split_end = (cur.split_elem < cur.limit) ? cur.split_elem : cur.limit;
    if (first_q) begin
      piece_lo = cur.vstart;
      piece_hi = VSTART_W'(split_end - 1'b1);
    end else begin
      piece_lo = VSTART_W'(cur.split_elem - VL_W'(cur.split_straddle));
      piece_hi = VSTART_W'(cur.limit - 1'b1);
    end
  end

  // blocks after the first, modulo the 8 KiB window the 7-bit fields span
  logic [PAGE_OFFSET_W-BLOCK_OFF_W:0] block_span;
  assign block_span = cur.last_off[PAGE_OFFSET_W:BLOCK_OFF_W] - cur.first_va[PAGE_OFFSET_W:BLOCK_OFF_W];

  // An indexed element ends only once the address of the next one is there
  logic elem_done;
  logic addr_wait;
  logic start;

  assign elem_done = (state_q == AG_WALK) && cur.strided && !(elem_split && !piece_q) && field_last;
  assign addr_wait = cur.indexed && elem_done && !piece_last && !addr_valid_i;
  assign emit = ((state_q == AG_WALK) || (state_q == AG_MARK)) && (!s1_valid_q || s1_ready) &&
      !addr_wait;
  assign start = (state_q == AG_IDLE) && (ptr_q != tail_i) && (cur.vm || v0_ok_i[cur.id]) &&
      (!cur.indexed || cur.empty || addr_valid_i);
  assign addr_ready_o = rst_ni && cur.indexed &&
      ((start && !cur.empty) || (emit && elem_done && !piece_last));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= AG_IDLE;
      ptr_q <= '0;
      addr_q <= '0;
      elem_q <= '0;
      field_addr_q <= '0;
      field_q <= '0;
      seq_q <= '0;
      piece_q <= 1'b0;
      first_q <= 1'b0;
      seg_q <= 1'b0;
      blocks_q <= '0;
      mul_q <= '0;
    end else begin
      unique case (state_q)
        AG_IDLE: begin
          // masked strided elements read v0, so wait until it is final
          if (start) begin
            piece_q <= 1'b0;
            field_q <= '0;
            seq_q <= '0;
            first_q <= 1'b1;
            seg_q <= 1'b0;
            mul_q <= '0;
            elem_q <= VL_W'(cur.vstart);
            blocks_q <= BLOCK_CNT_W'(block_span);
            if (cur.empty) begin
              state_q <= AG_MARK;
            end else if (!cur.strided) begin
              addr_q  <= {cur.first_va[VADDR_W-1:BLOCK_OFF_W], BLOCK_OFF_W'(0)};
              state_q <= AG_WALK;
            end else if (cur.indexed) begin
              addr_q <= addr_i;
              field_addr_q <= addr_i;
              state_q <= AG_WALK;
            end else begin
              addr_q <= cur.first_va;
              field_addr_q <= cur.first_va;
              state_q <= (cur.vstart != '0) ? AG_MUL : AG_WALK;
            end
          end
        end

        // base + vstart * stride, one vstart bit per cycle
        AG_MUL: begin
          if (cur.vstart[mul_q]) begin
            addr_q <= addr_q + (cur.stride << mul_q);
            field_addr_q <= addr_q + (cur.stride << mul_q);
          end
          mul_q <= mul_q + 1'b1;
          if (mul_q == MUL_CNT_W'(VSTART_W - 1)) state_q <= AG_WALK;
        end

        AG_WALK: begin
          if (emit) begin
            if (!cur.strided) begin
              addr_q   <= addr_q + VADDR_W'(BURST_BYTES);
              blocks_q <= blocks_q - 1'b1;
              first_q  <= 1'b0;
              if (addr_q[PAGE_OFFSET_W-1:BLOCK_OFF_W] == '1) seg_q <= 1'b1;
              // the last block closes a unit-stride instruction, no marker needed
              if (piece_last) begin
                ptr_q   <= ptr_q + 1'b1;
                state_q <= AG_IDLE;
              end
            end else if (elem_split && !piece_q) begin
              piece_q <= 1'b1;
            end else if (!field_last) begin
              piece_q <= 1'b0;
              field_q <= field_q + 1'b1;
              seq_q <= seq_q + 1'b1;
              field_addr_q <= field_addr_q + VADDR_W'(elem_bytes);
            end else begin
              piece_q <= 1'b0;
              field_q <= '0;
              seq_q   <= seq_q + 1'b1;
              elem_q  <= elem_q + 1'b1;
              if (cur.indexed) begin
                addr_q <= addr_i;
                field_addr_q <= addr_i;
              end else begin
                addr_q <= addr_q + cur.stride;
                field_addr_q <= addr_q + cur.stride;
              end
            end
            if (piece_last && cur.strided) state_q <= AG_MARK;
          end
        end

        AG_MARK: begin
          if (emit) begin
            ptr_q   <= ptr_q + 1'b1;
            state_q <= AG_IDLE;
          end
        end

        default: state_q <= AG_IDLE;
      endcase
    end
  end

  // Translate
  logic page_valid_q;
  logic [VADDR_W-1:PAGE_OFFSET_W] page_va_q;
  xlat_t page_q;
  xlat_t use_xlat;
  logic page_idle_q;

  logic [VADDR_W-1:PAGE_OFFSET_W] size_mask;
  logic same_page;
  logic need_xlat;
  logic s1_go;
  logic s2_valid_q;
  xfer_t s2_q;
  logic s2_free;
  xfer_t s1_out;
  logic [PADDR_W-1:0] paddr;

  // Active elements of a new page. v0 is final while a masked access walks,
  // because it starts only once v0_ok is seen and keeps v0 until it is freed.
  logic [VLEN-1:0] from_lo;
  logic [VLEN-1:0] to_hi;
  logic xlat_idle;
  logic page_idle;
  logic no_access;
  logic s1_skip;

  always_comb begin
    for (int i = 0; i < VLEN; i++) begin
      from_lo[i] = VSTART_W'(i) >= s1_lo_q;
      to_hi[i]   = VSTART_W'(i) <= s1_hi_q;
    end
  end

  assign xlat_idle = !(|(v0_i & from_lo & to_hi));

  always_comb begin
    size_mask = '1;
    if (page_q.size == PGSIZE_2M) size_mask[20:PAGE_OFFSET_W] = '0;
    if (page_q.size == PGSIZE_1G) size_mask[29:PAGE_OFFSET_W] = '0;
    same_page = page_valid_q &&
        (((s1_q.addr[VADDR_W-1:PAGE_OFFSET_W] ^ page_va_q) & size_mask) == '0);
    need_xlat = s1_valid_q && (s1_q.kind != XFER_MARKER) && !same_page;
    use_xlat = same_page ? page_q : xlat.xlat;

    paddr = {use_xlat.ppn, s1_q.addr[PAGE_OFFSET_W-1:0]};
    if (use_xlat.size == PGSIZE_2M) paddr[20:PAGE_OFFSET_W] = s1_q.addr[20:PAGE_OFFSET_W];
    if (use_xlat.size == PGSIZE_1G) paddr[29:PAGE_OFFSET_W] = s1_q.addr[29:PAGE_OFFSET_W];

    // a masked unit-stride page without an active element is never accessed
    page_idle = same_page ? page_idle_q : xlat_idle;
    no_access = use_xlat.no_access || (s1_masked_q && page_idle);
    s1_skip = (s1_q.kind == XFER_SKIP) ||
        ((s1_q.kind == XFER_DATA) && s1_q.strided && use_xlat.no_access);

    s1_out = s1_q;
    s1_out.addr = VADDR_W'(paddr);
    if (s1_skip) s1_out.kind = XFER_SKIP;
    else if ((s1_q.kind == XFER_DATA) && !s1_q.strided && no_access) s1_out.kind = XFER_PHANTOM;
  end

  assign s2_free = !s2_valid_q || out_ready_i;
  assign s1_go = s1_valid_q && (!need_xlat || xlat.valid) && (s2_free || s1_skip);
  assign s1_ready = !s1_valid_q || s1_go;
  assign xlat.ready = s1_go && need_xlat && rst_ni;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q <= '0;
      s1_masked_q <= 1'b0;
      s1_lo_q <= '0;
      s1_hi_q <= '0;
    end else if (s1_ready) begin
      s1_valid_q <= emit;
      if (emit) begin
        s1_q <= piece;
        s1_masked_q <= !cur.vm && !cur.strided;
        s1_lo_q <= piece_lo;
        s1_hi_q <= piece_hi;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      page_valid_q <= 1'b0;
      page_va_q <= '0;
      page_q <= '0;
      page_idle_q <= 1'b0;
    end else if (s1_go) begin
      if ((s1_q.kind == XFER_MARKER) || s1_q.last) begin
        page_valid_q <= 1'b0;
      end else if (need_xlat) begin
        page_valid_q <= 1'b1;
        page_va_q <= s1_q.addr[VADDR_W-1:PAGE_OFFSET_W];
        page_q <= xlat.xlat;
        page_idle_q <= xlat_idle;
      end
    end
  end

  // frames of unit-stride ranges
  assign frame_valid_o = s1_go && !s1_q.strided && (s1_q.kind == XFER_DATA);
  assign frame_tab_o = s1_q.tab;
  assign frame_seg_o = s1_q.seg;
  assign frame_unused_o = no_access;
  assign frame_o = paddr[PADDR_W-1:PAGE_OFFSET_W];

  // Issue
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_q <= '0;
    end else if (s2_free) begin
      s2_valid_q <= s1_go && !s1_skip;
      if (s1_go) s2_q <= s1_out;
    end
  end

  assign out_valid_o = s2_valid_q;
  assign out_o = s2_q;

endmodule
