rtl/perm/ev_perm_pkg.sv
rtl/perm/ev_perm_masm.sv
rtl/perm/ev_perm_mwr.sv
rtl/perm/ev_perm_rows_plan.sv
rtl/perm/ev_perm_rows_pass.sv
rtl/perm/ev_perm_rows.sv
rtl/perm/ev_perm_cmp.sv
rtl/perm/ev_perm_wr_port.sv
rtl/perm/ev_perm_eng.sv
rtl/perm/ev_perm.sv
