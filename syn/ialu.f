rtl/ev_pkg.sv
-f rtl/ialu/ev_ialu.f
rtl/lane/ev_lane_pkg.sv
syn/ialu/ev_ialu_syn.sv
