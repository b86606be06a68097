rtl/red/ev_red_chk.sv
