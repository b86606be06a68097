// Hazard proof harness: ev_sb_core at 4 IDs, 8 rows and two source slots
module ev_sb_fv #(
    parameter int unsigned NUM_IDS = 4,
    parameter int unsigned NUM_SRC = 2,
    parameter int unsigned NUM_ROWS = 8,
    parameter int unsigned MAX_STEPS = 8,
    parameter int unsigned NUM_PROG = 1,
    localparam int unsigned ID_W = $clog2(NUM_IDS),
    localparam int unsigned ROW_IDX_W = $clog2(NUM_ROWS),
    localparam int unsigned ROW_LIM_W = ROW_IDX_W + 1,
    localparam int unsigned STEP_CNT_W = $clog2(MAX_STEPS) + 1
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  alloc_valid_i,
    input logic [      ID_W-1:0]                 alloc_id_i,
    input logic                                  alloc_dst_valid_i,
    input logic [ ROW_IDX_W-1:0]                 alloc_dst_base_i,
    input logic [ ROW_LIM_W-1:0]                 alloc_dst_rows_i,
    input logic [   NUM_SRC-1:0]                 alloc_src_valid_i,
    input logic [   NUM_SRC-1:0][ ROW_IDX_W-1:0] alloc_src_base_i,
    input logic [   NUM_SRC-1:0][ ROW_LIM_W-1:0] alloc_src_rows_i,
    input logic [   NUM_SRC-1:0][           1:0] alloc_src_rate_i,
    input logic [STEP_CNT_W-1:0]                 alloc_steps_i,
    input logic                                  free_valid_i,
    input logic [      ID_W-1:0]                 free_id_i,
    input logic [  NUM_PROG-1:0]                 rd_valid_i,
    input logic [  NUM_PROG-1:0][      ID_W-1:0] rd_id_i,
    input logic [  NUM_PROG-1:0][STEP_CNT_W-1:0] rd_count_i,
    input logic [  NUM_PROG-1:0]                 wr_valid_i,
    input logic [  NUM_PROG-1:0][      ID_W-1:0] wr_id_i,
    input logic [  NUM_PROG-1:0][STEP_CNT_W-1:0] wr_count_i
);

  logic [NUM_IDS-1:0][NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim;
  logic [NUM_IDS-1:0][ROW_LIM_W-1:0] dst_lim;

  // the proof starts in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_ni);
  end

  ev_sb_core #(
      .NUM_IDS  (NUM_IDS),
      .NUM_SRC  (NUM_SRC),
      .NUM_ROWS (NUM_ROWS),
      .MAX_STEPS(MAX_STEPS),
      .NUM_PROG (NUM_PROG)
  ) u_core (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_id_i       (alloc_id_i),
      .alloc_dst_valid_i(alloc_dst_valid_i),
      .alloc_dst_base_i (alloc_dst_base_i),
      .alloc_dst_rows_i (alloc_dst_rows_i),
      .alloc_src_valid_i(alloc_src_valid_i),
      .alloc_src_base_i (alloc_src_base_i),
      .alloc_src_rows_i (alloc_src_rows_i),
      .alloc_src_rate_i (alloc_src_rate_i),
      .alloc_steps_i    (alloc_steps_i),
      .free_valid_i     (free_valid_i),
      .free_id_i        (free_id_i),
      .rd_valid_i       (rd_valid_i),
      .rd_id_i          (rd_id_i),
      .rd_count_i       (rd_count_i),
      .wr_valid_i       (wr_valid_i),
      .wr_id_i          (wr_id_i),
      .wr_count_i       (wr_count_i),
      .src_lim_o        (src_lim),
      .dst_lim_o        (dst_lim)
  );

endmodule
