rtl/lsu/ev_lsu_chk_pkg.sv
rtl/lsu/ev_utlb.sv
rtl/lsu/ev_lsu_chk_ffs.sv
rtl/lsu/ev_lsu_chk_buf.sv
rtl/lsu/ev_lsu_chk_out.sv
rtl/lsu/ev_lsu_chk_gen.sv
rtl/lsu/ev_lsu_chk_look.sv
rtl/lsu/ev_lsu_chk.sv
