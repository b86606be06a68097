rtl/ev_pkg.sv
rtl/if/ev_uop_if.sv
rtl/if/ev_vrf_wr_if.sv
rtl/if/ev_vrf_rd_if.sv
rtl/if/ev_v0_if.sv
rtl/if/ev_prog_if.sv
rtl/if/ev_done_if.sv
rtl/if/ev_mask_if.sv
rtl/common/ev_fifo.sv
rtl/fma/ev_lzc.sv
-f rtl/ialu/ev_ialu.f
-f rtl/cvt/ev_cvt.f
-f rtl/fdiv/ev_fdiv.f
-f rtl/lane/ev_lane.f
rtl/lane/ev_opq_chk.sv
rtl/lane/ev_opc_chk.sv
rtl/lane/ev_rd_arb_chk.sv
rtl/lane/ev_wr_arb_chk.sv
rtl/lane/ev_lane_chk.sv
rtl/lane/ev_lane_red_chk.sv
rtl/lane/ev_lane_lockstep_chk.sv
rtl/top/ev_v0_bcast.sv
rtl/top/ev_lane_mask_join.sv
dv/unit/lane/ev_lane_tb_pkg.sv
dv/unit/lane/ev_fma_beh.sv
dv/unit/lane/ev_lane_quad.sv
dv/unit/lane/tb_bind.sv
dv/unit/lane/tb_ev_lane.sv
