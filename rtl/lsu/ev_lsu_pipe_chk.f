rtl/lsu/ev_lsu_axi_chk.sv
rtl/lsu/ev_lsu_rd_chk.sv
rtl/lsu/ev_lsu_wr_chk.sv
rtl/lsu/ev_lsu_ord_chk.sv
rtl/lsu/ev_lsu_itab_chk.sv
rtl/lsu/ev_lsu_planq_chk.sv
rtl/lsu/ev_lsu_segbuf_chk.sv
rtl/lsu/ev_lsu_segst_chk.sv
