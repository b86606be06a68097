rtl/perm/ev_perm_chk.sv
