rtl/cvt/ev_cvt_chk.sv
