rtl/sb/ev_sb_core.sv
rtl/sb/ev_sb.sv
