rtl/ev_pkg.sv
rtl/if/ev_sb_if.sv
rtl/if/ev_prog_if.sv
rtl/if/ev_done_if.sv
rtl/if/ev_vrf_rd_if.sv
rtl/if/ev_vrf_wr_if.sv
rtl/if/ev_red_if.sv
rtl/if/ev_red_lane_if.sv
rtl/common/ev_fifo.sv
-f rtl/fma/ev_fma.f
-f rtl/red/ev_red.f
syn/red/ev_red_syn.sv
