rtl/ev_pkg.sv
rtl/if/ev_sb_if.sv
rtl/if/ev_prog_if.sv
rtl/if/ev_done_if.sv
rtl/if/ev_vrf_rd_if.sv
rtl/if/ev_vrf_wr_if.sv
rtl/if/ev_red_if.sv
rtl/if/ev_red_lane_if.sv
rtl/common/ev_fifo.sv
rtl/common/ev_fifo_chk.sv
-f rtl/fma/ev_fma.f
-f rtl/fma/ev_fma_chk.f
-f rtl/ialu/ev_ialu.f
-f rtl/cvt/ev_cvt.f
rtl/lane/ev_lane_pkg.sv
rtl/lane/ev_lane_red.sv
rtl/lane/ev_lane_red_chk.sv
-f rtl/red/ev_red.f
-f rtl/red/ev_red_chk.f
dv/unit/red/tb_red_lane.sv
dv/unit/red/tb_ev_red.sv
