rtl/ev_pkg.sv
rtl/if/ev_sb_if.sv
rtl/if/ev_prog_if.sv
rtl/if/ev_done_if.sv
rtl/if/ev_vrf_rd_if.sv
rtl/if/ev_vrf_wr_if.sv
rtl/if/ev_mask_if.sv
rtl/if/ev_val_if.sv
rtl/if/ev_perm_if.sv
rtl/common/ev_fifo.sv
-f rtl/perm/ev_perm.f
syn/perm/ev_perm_syn.sv
