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
rtl/common/ev_fifo_chk.sv
-f rtl/perm/ev_perm.f
-f rtl/perm/ev_perm_chk.f
dv/unit/perm/tb_ev_perm.sv
