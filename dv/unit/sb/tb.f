rtl/ev_pkg.sv
rtl/if/ev_sb_if.sv
rtl/if/ev_prog_if.sv
-f rtl/sb/ev_sb.f
-f rtl/sb/ev_sb_chk.f
-f rtl/sb/ev_sb_early_chk.f
dv/unit/sb/ev_sb_tb.sv
