rtl/ev_pkg.sv
rtl/sb/ev_sb_core.sv
