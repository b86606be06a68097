rtl/fma/ev_fma_pkg.sv
rtl/fma/ev_lzc.sv
rtl/fma/ev_lop3.sv
rtl/fma/ev_fma_lopfix.sv
rtl/fma/ev_fma_unpack.sv
rtl/fma/ev_fma_booth.sv
rtl/fma/ev_fma_expo.sv
rtl/fma/ev_fma_mul.sv
rtl/fma/ev_fma_segshift.sv
rtl/fma/ev_fma_align.sv
rtl/fma/ev_fma_prefix.sv
rtl/fma/ev_fma_add3.sv
rtl/fma/ev_fma_add4.sv
rtl/fma/ev_fma_lead.sv
rtl/fma/ev_fma_norm.sv
rtl/fma/ev_fma_round.sv
rtl/fma/ev_fma_front.sv
rtl/fma/ev_fma_back.sv
rtl/fma/ev_fma.sv
