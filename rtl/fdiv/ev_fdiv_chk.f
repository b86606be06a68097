rtl/fdiv/ev_fdiv_chk.sv
