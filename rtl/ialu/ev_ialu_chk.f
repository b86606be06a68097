rtl/ialu/ev_ialu_chk.sv
