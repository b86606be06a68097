rtl/common/ev_fifo.sv
rtl/common/ev_fifo_chk.sv
rtl/common/ev_ram_1r1w.sv
rtl/lsu/ev_lsu_planq.sv
rtl/lsu/ev_lsu_planq_chk.sv
dv/unit/lsu/tb_ev_lsu_planq.sv
