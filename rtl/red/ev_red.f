rtl/red/ev_red_pkg.sv
rtl/red/ev_red_alu.sv
rtl/red/ev_red_int.sv
rtl/red/ev_red_ostream.sv
rtl/red/ev_red_fsum.sv
rtl/red/ev_red.sv
