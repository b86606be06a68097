rtl/fma/ev_fma_chk.sv
