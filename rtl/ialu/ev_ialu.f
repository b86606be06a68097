rtl/ialu/ev_ialu_pkg.sv
rtl/ialu/ev_ialu_add.sv
rtl/ialu/ev_ialu_shr.sv
rtl/ialu/ev_ialu_shl.sv
rtl/ialu/ev_ialu_mul.sv
rtl/ialu/ev_ialu_alu.sv
rtl/ialu/ev_ialu.sv
