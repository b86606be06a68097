// Lane-internal widths and transfer types
package ev_lane_pkg;
  import ev_pkg::*;

  // Register file banks
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_ROWS = NUM_ROWS / NUM_BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_ROWS);
  localparam int unsigned BANK_RD_PORTS = 3;
  localparam int unsigned RD_PORT_W = $clog2(BANK_RD_PORTS);

  // Element slots of one lane word at SEW 8, and flag slots of the FMA
  localparam int unsigned WORD_SLOTS = LANE_BYTES;
  localparam int unsigned WIDE_W = 2 * LANE_W;
  localparam int unsigned FMA_SLOTS = 4;
  localparam int unsigned WORD_IDX_W = $clog2(NUM_LANES * MAX_STEPS);

  // Pipeline depths of the lane units
  localparam int unsigned FMA_LATENCY = 5;
  localparam int unsigned IALU_LATENCY = 4;
  localparam int unsigned CVT_LATENCY = 3;

  // A micro-op granted in cycle t crosses the exchange in t+1, is selected from the
  // exchange registers in t+2, waits in its unit's input flops in t+3 and is written
  // when it leaves the unit, so it reserves write slot LATENCY+3 of the calendar when
  // it is granted
  localparam int unsigned WR_SLOT_FMA = FMA_LATENCY + 3;
  localparam int unsigned WR_SLOT_IALU = IALU_LATENCY + 3;
  localparam int unsigned WR_SLOT_CVT = CVT_LATENCY + 3;
  localparam int unsigned CAL_SLOTS = WR_SLOT_FMA + 1;

  // Lane units, the index of their operand queues
  localparam int unsigned LU_FMA = 0;
  localparam int unsigned LU_IALU = 1;
  localparam int unsigned LU_CVT = 2;
  localparam int unsigned LU_FDIV = 3;
  localparam int unsigned NUM_UNIT_QUEUES = NUM_LANE_UNITS;

  // Read requesters of the banks: the micro-op picked from the unit queues, then the
  // shared read ports
  localparam int unsigned RQ_UNIT = 0;
  localparam int unsigned RQ_LSU = 1;
  localparam int unsigned RQ_PERM = 2;
  localparam int unsigned RQ_RED = 3;
  localparam int unsigned NUM_SHARED_RD = 3;
  localparam int unsigned NUM_RD_REQ = 1 + NUM_SHARED_RD;
  localparam int unsigned RD_REQ_W = $clog2(NUM_RD_REQ);

  // Shared write ports and the divide result buffer, in their order of priority
  localparam int unsigned NUM_SHARED_WR = 3;
  localparam int unsigned WP_LSU = 0;
  localparam int unsigned WP_PERM = 1;
  localparam int unsigned WP_RED = 2;
  localparam int unsigned WP_FDIV = 3;
  localparam int unsigned NUM_WR_PORTS = NUM_SHARED_WR + 1;

  // Pipelined units that write into reserved slots: FMA, IALU and CVT
  localparam int unsigned NUM_WR_UNITS = 3;

  // Lane unit that runs the adds of a lane tree
  typedef enum logic [1:0] {
    RU_FMA  = 2'd0,
    RU_IALU = 2'd1,
    RU_CVT  = 2'd2
  } red_unit_e;

  // FMA operand sources
  typedef enum logic [1:0] {
    SRC_SEL_VS1 = 2'd0,
    SRC_SEL_VS2 = 2'd1,
    SRC_SEL_VD  = 2'd2
  } src_sel_e;

  // How a micro-op drives the FMA
  typedef struct packed {
    fp_fmt_e  fmt;
    src_sel_e a_sel;
    src_sel_e b_sel;
    src_sel_e c_sel;
    logic     a_narrow;
    logic     b_narrow;
    logic     c_narrow;
    logic     b_one;
    logic     mul_only;
    logic     neg_prod;
    logic     neg_addend;
  } fma_ctl_t;

  // Operand collector entry; writes is low for mask-producing micro-ops, whose bits go
  // to ev_perm
  typedef struct packed {
    lane_uop_t             uop;
    fma_ctl_t              ctl;
    logic [XCHG_OPNDS-1:0] rd_en;
    logic                  writes;
    logic                  v0_data;
  } opq_entry_t;

  // Tag carried through the FMA pipeline; red marks the adds of the reduction engine
  typedef struct packed {
    logic                  red;
    logic [ID_W-1:0]       id;
    logic                  last;
    logic [STEP_W-1:0]     step;
    logic [ROW_IDX_W-1:0]  row;
    logic [LANE_BYTES-1:0] be;
    logic [FMA_SLOTS-1:0]  active;
  } fma_tag_t;

  // Tag carried through ev_ialu, ev_cvt and ev_fdiv
  typedef struct packed {
    logic                  red;
    logic [ID_W-1:0]       id;
    logic                  last;
    logic [STEP_W-1:0]     step;
    logic [ROW_IDX_W-1:0]  row;
    logic [LANE_BYTES-1:0] be;
    logic                  writes;
    vsew_e                 sew;
    logic [WORD_SLOTS-1:0] active;
  } unit_tag_t;

  // FMA input flops
  typedef struct packed {
    fp_fmt_e           fmt;
    logic              a_narrow;
    logic              b_narrow;
    logic              c_narrow;
    logic [LANE_W-1:0] a;
    logic [LANE_W-1:0] b;
    logic [LANE_W-1:0] c;
    logic              b_one;
    logic              mul_only;
    logic              neg_prod;
    logic              neg_addend;
    logic [2:0]        rm;
    fma_tag_t          tag;
  } fma_in_t;

  // IALU and CVT input flops
  typedef struct packed {
    lane_uop_t             uop;
    logic [LANE_W-1:0]     vs1;
    logic [WIDE_W-1:0]     vs2;
    logic [LANE_W-1:0]     vd;
    logic [WORD_SLOTS-1:0] active;
    logic [WORD_SLOTS-1:0] v0;
    unit_tag_t             tag;
  } unit_in_t;

  // Divide input register
  typedef struct packed {
    lane_uop_t             uop;
    logic [LANE_W-1:0]     vs1;
    logic [LANE_W-1:0]     vs2;
    logic [WORD_SLOTS-1:0] active;
    unit_tag_t             tag;
  } fdiv_in_t;

  // Result of a lane unit into its write slot
  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic                  last;
    logic [STEP_W-1:0]     step;
    logic [ROW_IDX_W-1:0]  row;
    logic [LANE_W-1:0]     data;
    logic [LANE_BYTES-1:0] be;
    logic [FFLAGS_W-1:0]   fflags;
    logic                  vxsat;
  } unit_wr_t;

  // Mask bits of one lane word for ev_perm
  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic                  last;
    logic [STEP_W-1:0]     step;
    vsew_e                 sew;
    logic [WORD_SLOTS-1:0] bits;
    logic [WORD_SLOTS-1:0] active;
  } lane_mask_t;

  function automatic logic [LANE_UNIT_W-1:0] unit_index(unit_e unit);
    return LANE_UNIT_W'(unit - UNIT_FMA);
  endfunction

  // Absolute row 0 and 1 belong to v0
  function automatic logic is_v0_row(logic [ROW_IDX_W-1:0] row);
    return row < ROW_IDX_W'(ROWS_PER_REG);
  endfunction

  // Destination SEW of a lane micro-op
  function automatic logic [1:0] dest_sew(vsew_e sew, logic widen);
    // SEW 64 never widens, so the carry out is always zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    sum = sew + 3'(widen);
    return sum[1:0];
  endfunction

endpackage
