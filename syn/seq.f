rtl/ev_pkg.sv
rtl/if/ev_uop_if.sv
rtl/if/ev_sb_if.sv
rtl/if/ev_prog_if.sv
rtl/if/ev_done_if.sv
rtl/if/ev_vrf_wr_if.sv
rtl/if/ev_vrf_rd_if.sv
rtl/if/ev_v0_if.sv
rtl/if/ev_resp_if.sv
rtl/if/ev_ans_if.sv
rtl/if/ev_mem_if.sv
rtl/if/ev_xlat_if.sv
rtl/if/ev_chkres_if.sv
rtl/if/ev_mmu_if.sv
rtl/if/ev_axi_if.sv
rtl/if/ev_mask_if.sv
rtl/if/ev_val_if.sv
rtl/if/ev_perm_if.sv
rtl/if/ev_red_if.sv
rtl/common/ev_fifo.sv
rtl/common/ev_ram_1r1w.sv
-f rtl/seq/ev_seq.f
