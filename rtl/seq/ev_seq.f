rtl/seq/ev_seq_pkg.sv
rtl/seq/ev_seq_dec.sv
rtl/seq/ev_seq_entry.sv
rtl/seq/ev_seq_disp.sv
rtl/seq/ev_seq_fma.sv
rtl/seq/ev_seq.sv
