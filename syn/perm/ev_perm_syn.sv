// ev_perm with flat ports, for synthesis of the unit alone
module ev_perm_syn
  import ev_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       instr_valid_i,
    output logic                                                       instr_ready_o,
    input  perm_instr_t                                                instr_i,
    input  logic                                                       alloc_valid_i,
    input  logic        [      ID_W-1:0]                               alloc_id_i,
    input  logic        [ ROW_IDX_W-1:0]                               alloc_base_i,
    input  logic        [   NUM_IDS-1:0][  NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim_i,
    input  logic        [   NUM_IDS-1:0][ROW_LIM_W-1:0]                dst_lim_i,
    input  logic        [           1:0]                               mask_valid_i,
    input  logic        [           1:0][     ID_W-1:0]                mask_id_i,
    input  logic        [           1:0]                               mask_last_i,
    input  logic        [           1:0][   STEP_W-1:0]                mask_step_i,
    input  vsew_e       [           1:0]                               mask_sew_i,
    input  logic        [           1:0][ROW_BYTES-1:0]                mask_bits_i,
    input  logic        [           1:0][ROW_BYTES-1:0]                mask_active_i,
    output logic                                                       rd_req_valid_o,
    input  logic                                                       rd_req_ready_i,
    output logic        [      ID_W-1:0]                               rd_req_id_o,
    output logic        [ ROW_IDX_W-1:0]                               rd_req_row_o,
    input  logic                                                       rd_resp_valid_i,
    input  logic        [     ROW_W-1:0]                               rd_resp_data_i,
    output logic                                                       wr_valid_o,
    input  logic                                                       wr_ready_i,
    output logic        [      ID_W-1:0]                               wr_id_o,
    output logic        [ ROW_IDX_W-1:0]                               wr_row_o,
    output logic        [     ROW_W-1:0]                               wr_data_o,
    output logic        [ ROW_BYTES-1:0]                               wr_be_o,
    output logic                                                       prog_rd_valid_o,
    output logic        [      ID_W-1:0]                               prog_rd_id_o,
    output logic        [STEP_CNT_W-1:0]                               prog_rd_count_o,
    output logic                                                       prog_wr_valid_o,
    output logic        [      ID_W-1:0]                               prog_wr_id_o,
    output logic        [STEP_CNT_W-1:0]                               prog_wr_count_o,
    output logic                                                       done_valid_o,
    output logic        [      ID_W-1:0]                               done_id_o,
    output logic                                                       done_last_o,
    output logic        [  FFLAGS_W-1:0]                               done_fflags_o,
    output logic                                                       done_vxsat_o,
    output logic                                                       val_valid_o,
    output logic        [      XLEN-1:0]                               val_value_o,
    output logic                                                       ialu_credit_o,
    output logic                                                       cvt_credit_o,
    output logic                                                       busy_o
);

  localparam int unsigned MASK_IALU = 0;
  localparam int unsigned MASK_CVT = 1;

  ev_perm_if instr ();
  ev_sb_if sb ();
  ev_mask_if ialu_mask ();
  ev_mask_if cvt_mask ();
  ev_vrf_rd_if vrf_rd ();
  ev_vrf_wr_if vrf_wr ();
  ev_prog_if prog ();
  ev_done_if done ();
  ev_val_if val ();

  assign instr.valid   = instr_valid_i;
  assign instr.instr   = instr_i;
  assign instr_ready_o = instr.ready;

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_lim
    assign sb.src_lim[i] = src_lim_i[i];
    assign sb.dst_lim[i] = dst_lim_i[i];
  end

  assign ialu_mask.valid = mask_valid_i[MASK_IALU];
  assign ialu_mask.id = mask_id_i[MASK_IALU];
  assign ialu_mask.last = mask_last_i[MASK_IALU];
  assign ialu_mask.step = mask_step_i[MASK_IALU];
  assign ialu_mask.sew = mask_sew_i[MASK_IALU];
  assign ialu_mask.bits = mask_bits_i[MASK_IALU];
  assign ialu_mask.active = mask_active_i[MASK_IALU];
  assign cvt_mask.valid = mask_valid_i[MASK_CVT];
  assign cvt_mask.id = mask_id_i[MASK_CVT];
  assign cvt_mask.last = mask_last_i[MASK_CVT];
  assign cvt_mask.step = mask_step_i[MASK_CVT];
  assign cvt_mask.sew = mask_sew_i[MASK_CVT];
  assign cvt_mask.bits = mask_bits_i[MASK_CVT];
  assign cvt_mask.active = mask_active_i[MASK_CVT];

  assign rd_req_valid_o = vrf_rd.req_valid;
  assign rd_req_id_o = vrf_rd.req_id;
  assign rd_req_row_o = vrf_rd.req_row;
  assign vrf_rd.req_ready = rd_req_ready_i;
  assign vrf_rd.resp_valid = rd_resp_valid_i;
  assign vrf_rd.resp_data = rd_resp_data_i;

  assign wr_valid_o = vrf_wr.valid;
  assign wr_id_o = vrf_wr.id;
  assign wr_row_o = vrf_wr.row;
  assign wr_data_o = vrf_wr.data;
  assign wr_be_o = vrf_wr.be;
  assign vrf_wr.ready = wr_ready_i;

  assign prog_rd_valid_o = prog.rd_valid;
  assign prog_rd_id_o = prog.rd_id;
  assign prog_rd_count_o = prog.rd_count;
  assign prog_wr_valid_o = prog.wr_valid;
  assign prog_wr_id_o = prog.wr_id;
  assign prog_wr_count_o = prog.wr_count;
  assign done_valid_o = done.valid;
  assign done_id_o = done.id;
  assign done_last_o = done.last;
  assign done_fflags_o = done.fflags;
  assign done_vxsat_o = done.vxsat;
  assign val_valid_o = val.valid;
  assign val_value_o = val.value;

  ev_perm u_perm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .instr        (instr),
      .alloc_valid_i(alloc_valid_i),
      .alloc_id_i   (alloc_id_i),
      .alloc_base_i (alloc_base_i),
      .sb           (sb),
      .ialu_mask    (ialu_mask),
      .cvt_mask     (cvt_mask),
      .vrf_rd       (vrf_rd),
      .vrf_wr       (vrf_wr),
      .prog         (prog),
      .done         (done),
      .val          (val),
      .ialu_credit_o(ialu_credit_o),
      .cvt_credit_o (cvt_credit_o),
      .busy_o       (busy_o)
  );

endmodule
