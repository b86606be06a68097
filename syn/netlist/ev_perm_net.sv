// ev_perm in the netlist build, its interfaces taken to the flat ports of the ev_perm_syn netlist
module ev_perm
  import ev_pkg::*;
  import ev_perm_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
           ev_perm_if.dst                   instr,
    input  logic                            alloc_valid_i,
    input  logic            [     ID_W-1:0] alloc_id_i,
    input  logic            [ROW_IDX_W-1:0] alloc_base_i,
           ev_sb_if.unit                    sb,
           ev_mask_if.perm                  ialu_mask,
           ev_mask_if.perm                  cvt_mask,
           ev_vrf_rd_if.src                 vrf_rd,
           ev_vrf_wr_if.src                 vrf_wr,
           ev_prog_if.unit                  prog,
           ev_done_if.unit                  done,
           ev_val_if.src                    val,
    output logic                            ialu_credit_o,
    output logic                            cvt_credit_o,
    output logic                            busy_o
);

  logic [NUM_IDS-1:0][NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim;
  logic [NUM_IDS-1:0][ROW_LIM_W-1:0] dst_lim;

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_lim
    assign src_lim[i] = sb.src_lim[i];
    assign dst_lim[i] = sb.dst_lim[i];
  end

  // Mask ports in the order of ev_perm_syn, the integer unit's first
  ev_perm_syn_netlist u_netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .instr_valid_i  (instr.valid),
      .instr_ready_o  (instr.ready),
      .instr_i        (instr.instr),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_id_i     (alloc_id_i),
      .alloc_base_i   (alloc_base_i),
      .src_lim_i      (src_lim),
      .dst_lim_i      (dst_lim),
      .mask_valid_i   ({cvt_mask.valid, ialu_mask.valid}),
      .mask_id_i      ({cvt_mask.id, ialu_mask.id}),
      .mask_last_i    ({cvt_mask.last, ialu_mask.last}),
      .mask_step_i    ({cvt_mask.step, ialu_mask.step}),
      .mask_sew_i     ({cvt_mask.sew, ialu_mask.sew}),
      .mask_bits_i    ({cvt_mask.bits, ialu_mask.bits}),
      .mask_active_i  ({cvt_mask.active, ialu_mask.active}),
      .rd_req_valid_o (vrf_rd.req_valid),
      .rd_req_ready_i (vrf_rd.req_ready),
      .rd_req_id_o    (vrf_rd.req_id),
      .rd_req_row_o   (vrf_rd.req_row),
      .rd_resp_valid_i(vrf_rd.resp_valid),
      .rd_resp_data_i (vrf_rd.resp_data),
      .wr_valid_o     (vrf_wr.valid),
      .wr_ready_i     (vrf_wr.ready),
      .wr_id_o        (vrf_wr.id),
      .wr_row_o       (vrf_wr.row),
      .wr_data_o      (vrf_wr.data),
      .wr_be_o        (vrf_wr.be),
      .prog_rd_valid_o(prog.rd_valid),
      .prog_rd_id_o   (prog.rd_id),
      .prog_rd_count_o(prog.rd_count),
      .prog_wr_valid_o(prog.wr_valid),
      .prog_wr_id_o   (prog.wr_id),
      .prog_wr_count_o(prog.wr_count),
      .done_valid_o   (done.valid),
      .done_id_o      (done.id),
      .done_last_o    (done.last),
      .done_fflags_o  (done.fflags),
      .done_vxsat_o   (done.vxsat),
      .val_valid_o    (val.valid),
      .val_value_o    (val.value),
      .ialu_credit_o  (ialu_credit_o),
      .cvt_credit_o   (cvt_credit_o),
      .busy_o         (busy_o)
  );

endmodule
