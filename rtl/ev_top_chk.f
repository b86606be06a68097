rtl/common/ev_fifo_chk.sv
rtl/top/ev_top_chk.sv
rtl/top/ev_top_lat_chk.sv
rtl/top/ev_top_war_chk.sv
rtl/top/ev_top_raw_chk.sv
rtl/top/ev_top_rows_if.sv
rtl/top/ev_top_row_track.sv
-f rtl/seq/ev_seq_chk.f
-f rtl/sb/ev_sb_chk.f
-f rtl/sb/ev_sb_early_chk.f
-f rtl/cmt/ev_cmt_chk.f
-f rtl/fma/ev_fma_chk.f
-f rtl/ialu/ev_ialu_chk.f
-f rtl/cvt/ev_cvt_chk.f
-f rtl/fdiv/ev_fdiv_chk.f
-f rtl/lane/ev_lane_chk.f
-f rtl/lsu/ev_lsu_chk_chk.f
-f rtl/lsu/ev_lsu_pipe_chk.f
-f rtl/perm/ev_perm_chk.f
-f rtl/red/ev_red_chk.f
