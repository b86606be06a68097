rtl/cvt/ev_cvt_pkg.sv
rtl/cvt/ev_cvt_conv.sv
rtl/cvt/ev_cvt_fpops.sv
rtl/cvt/ev_cvt.sv
