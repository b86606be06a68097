rtl/lane/ev_opq_chk.sv
rtl/lane/ev_opc_chk.sv
rtl/lane/ev_rd_arb_chk.sv
rtl/lane/ev_wr_arb_chk.sv
rtl/lane/ev_lane_chk.sv
rtl/lane/ev_lane_red_chk.sv
rtl/lane/ev_lane_lockstep_chk.sv
rtl/lane/ev_lane_lockstep_bind.sv
