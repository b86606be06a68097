rtl/lsu/ev_lsu_chk_buf_chk.sv
rtl/lsu/ev_lsu_chk_gen_chk.sv
rtl/lsu/ev_lsu_chk_chk.sv
