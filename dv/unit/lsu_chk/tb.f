rtl/ev_pkg.sv
rtl/if/ev_mem_if.sv
rtl/if/ev_ans_if.sv
rtl/if/ev_mmu_if.sv
rtl/if/ev_xlat_if.sv
rtl/if/ev_chkres_if.sv
rtl/if/ev_sb_if.sv
rtl/if/ev_vrf_rd_if.sv
rtl/common/ev_fifo.sv
rtl/common/ev_fifo_chk.sv
rtl/common/ev_ram_1r1w.sv
-f rtl/lsu/ev_lsu_chk.f
-f rtl/lsu/ev_lsu_chk_chk.f
dv/unit/lsu_chk/tb_ev_lsu_chk.sv
