rtl/sb/ev_sb_chk.sv
