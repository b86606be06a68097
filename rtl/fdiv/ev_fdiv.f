rtl/fdiv/ev_fdiv_est_pkg.sv
rtl/fdiv/ev_fdiv_pkg.sv
rtl/fdiv/ev_fdiv_unpack.sv
rtl/fdiv/ev_fdiv_qds.sv
rtl/fdiv/ev_fdiv_iter.sv
rtl/fdiv/ev_fdiv_est.sv
rtl/fdiv/ev_fdiv_fp.sv
rtl/fdiv/ev_fdiv_slice.sv
rtl/fdiv/ev_fdiv.sv
