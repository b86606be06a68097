# Leading-one prediction bound and correction at 16 bits; run here with sby -f lop.sby
[options]
mode prove

[engines]
smtbmc bitwuzla

[script]
read_slang ev_lzc.sv ev_lop3.sv ev_fma_lopfix.sv ev_lop3_prop.sv --top ev_lop3_prop
prep -top ev_lop3_prop

[files]
../../rtl/fma/ev_lzc.sv
../../rtl/fma/ev_lop3.sv
../../rtl/fma/ev_fma_lopfix.sv
ev_lop3_prop.sv
