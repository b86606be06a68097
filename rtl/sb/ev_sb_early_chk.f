rtl/sb/ev_sb_early_chk.sv
