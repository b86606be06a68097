rtl/ev_pkg.sv
rtl/fma/ev_lzc.sv
-f rtl/fdiv/ev_fdiv.f
