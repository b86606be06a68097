rtl/seq/ev_seq_pkg.sv
rtl/seq/ev_seq_dec_lane.sv
rtl/seq/ev_seq_dec_perm.sv
rtl/seq/ev_seq_dec_red.sv
rtl/seq/ev_seq_dec_mem.sv
rtl/seq/ev_seq_dec.sv
rtl/seq/ev_seq_entry.sv
rtl/seq/ev_seq_iq.sv
rtl/seq/ev_seq_disp.sv
rtl/seq/ev_seq_lu.sv
rtl/seq/ev_seq_offer.sv
rtl/seq/ev_seq_uop_arb.sv
rtl/seq/ev_seq.sv
