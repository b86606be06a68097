rtl/ev_pkg.sv
rtl/if/ev_resp_if.sv
rtl/if/ev_ans_if.sv
rtl/if/ev_sb_if.sv
rtl/if/ev_done_if.sv
rtl/if/ev_val_if.sv
rtl/common/ev_fifo.sv
-f rtl/cmt/ev_cmt.f
-f rtl/cmt/ev_cmt_chk.f
dv/unit/cmt/ev_cmt_tb.sv
