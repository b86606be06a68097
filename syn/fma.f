rtl/ev_pkg.sv
-f rtl/fma/ev_fma.f
rtl/lane/ev_lane_pkg.sv
syn/fma/ev_fma_syn.sv
