rtl/ev_pkg.sv
rtl/fma/ev_lzc.sv
-f rtl/cvt/ev_cvt.f
rtl/lane/ev_lane_pkg.sv
syn/cvt/ev_cvt_syn.sv
