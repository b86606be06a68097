rtl/ev_pkg.sv
rtl/fma/ev_lzc.sv
-f rtl/fdiv/ev_fdiv.f
rtl/lane/ev_lane_pkg.sv
syn/fdiv/ev_fdiv_syn.sv
