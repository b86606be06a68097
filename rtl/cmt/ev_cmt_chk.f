rtl/cmt/ev_cmt_chk.sv
