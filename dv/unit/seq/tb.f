rtl/ev_pkg.sv
rtl/if/ev_resp_if.sv
rtl/if/ev_ans_if.sv
rtl/if/ev_mem_if.sv
rtl/if/ev_sb_if.sv
rtl/if/ev_uop_if.sv
rtl/if/ev_perm_if.sv
rtl/if/ev_red_if.sv
rtl/common/ev_fifo.sv
rtl/common/ev_fifo_chk.sv
-f rtl/seq/ev_seq.f
-f rtl/seq/ev_seq_chk.f
dv/tb/ev_tb_pkg.sv
dv/model/ev_ref_mem_pkg.sv
dv/model/ev_fp_ref_pkg.sv
dv/model/ev_ref_model_pkg.sv
dv/unit/seq/ev_seq_tb.sv
