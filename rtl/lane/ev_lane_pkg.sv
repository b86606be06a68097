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
  localparam int unsigned FMA_SLOTS = 4;
  localparam int unsigned WORD_IDX_W = $clog2(NUM_LANES * MAX_STEPS);

  // FMA pipeline depth, and the write slot a micro-op reserves when it leaves the collector
  localparam int unsigned FMA_LATENCY = 5;
  localparam int unsigned FMA_WR_DELAY = FMA_LATENCY + 1;

  // Read requesters of the collector: lane unit queues first, the shared read port last
  localparam int unsigned NUM_UNIT_QUEUES = 1;
  localparam int unsigned RQ_FMA = 0;
  localparam int unsigned RQ_LSU = NUM_UNIT_QUEUES;
  localparam int unsigned NUM_RD_REQ = NUM_UNIT_QUEUES + 1;
  localparam int unsigned RD_REQ_W = (NUM_RD_REQ > 1) ? $clog2(NUM_RD_REQ) : 1;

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

  // Operand collector entry
  typedef struct packed {
    lane_uop_t             uop;
    fma_ctl_t              ctl;
    logic [XCHG_OPNDS-1:0] rd_en;
  } opq_entry_t;

  // Tag carried through the FMA pipeline
  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic                  last;
    logic [STEP_W-1:0]     step;
    logic [ROW_IDX_W-1:0]  row;
    logic [LANE_BYTES-1:0] be;
    logic [FMA_SLOTS-1:0]  active;
  } fma_tag_t;

  // Result of a lane unit into its write slot
  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic                  last;
    logic [STEP_W-1:0]     step;
    logic [ROW_IDX_W-1:0]  row;
    logic [LANE_W-1:0]     data;
    logic [LANE_BYTES-1:0] be;
    logic [FFLAGS_W-1:0]   fflags;
  } unit_wr_t;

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
