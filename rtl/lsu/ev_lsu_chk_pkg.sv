// Sizes, step types and page helpers of the LSU page checker
package ev_lsu_chk_pkg;
  import ev_pkg::*;

  localparam int unsigned PAGE_W = VADDR_W - PAGE_OFFSET_W;
  localparam int unsigned ELEM_W = VSTART_W;
  localparam int unsigned UTLB_IDX_W = $clog2(UTLB_ENTRIES);
  localparam int unsigned OFFSET_W = 14;
  localparam int unsigned SEG_W = 7;
  localparam int unsigned SV39_TOP = 38;
  localparam int unsigned LEVEL_W = 9;
  localparam int unsigned PAGE_A = 0;
  localparam int unsigned PAGE_B = 1;
  localparam int unsigned QUOT_IN_W = 10;
  localparam int unsigned RECIP_W = 14;
  localparam int unsigned RECIP_SHIFT = 13;

  // Instruction context that every step of an instruction carries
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

  // One step of the page check, at most two 4 KiB pages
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

endpackage
