rtl/lane/ev_lane_pkg.sv
rtl/lane/ev_vrf_bank.sv
rtl/lane/ev_opq.sv
rtl/lane/ev_rd_arb.sv
rtl/lane/ev_opc.sv
rtl/lane/ev_xchg_sel.sv
rtl/lane/ev_v0_copy.sv
rtl/lane/ev_elem_act.sv
rtl/lane/ev_wr_arb.sv
rtl/lane/ev_vrf.sv
rtl/lane/ev_fma_map.sv
rtl/lane/ev_unit_map.sv
rtl/lane/ev_lane_report.sv
rtl/lane/ev_lane_mask_out.sv
rtl/if/ev_red_lane_if.sv
rtl/lane/ev_lane_red.sv
rtl/lane/ev_lane_issue.sv
rtl/lane/ev_lane.sv
