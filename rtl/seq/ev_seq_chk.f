rtl/seq/ev_seq_chk.sv
