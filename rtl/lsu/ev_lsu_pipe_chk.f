rtl/lsu/ev_lsu_axi_chk.sv
rtl/lsu/ev_lsu_ag_chk.sv
rtl/lsu/ev_lsu_rd_req_chk.sv
rtl/lsu/ev_lsu_rd_asm_chk.sv
rtl/lsu/ev_lsu_rd_row_chk.sv
rtl/lsu/ev_lsu_wr_rows_chk.sv
rtl/lsu/ev_lsu_wr_beat_chk.sv
rtl/lsu/ev_lsu_wr_chk.sv
rtl/lsu/ev_lsu_ord_chk.sv
rtl/lsu/ev_lsu_itab_chk.sv
rtl/lsu/ev_lsu_planq_chk.sv
rtl/lsu/ev_lsu_segbuf_chk.sv
rtl/lsu/ev_lsu_segst_chk.sv
rtl/lsu/ev_lsu_seg_pick_chk.sv
