rtl/cmt/ev_cmt.sv
