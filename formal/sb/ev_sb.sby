[tasks]
bmc default
prove

[options]
bmc: mode bmc
bmc: depth 9
prove: mode prove

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
read_slang -D FORMAL ev_pkg.sv ev_sb_core.sv ev_sb_chk.sv ev_sb_fv.sv --top ev_sb_fv
prep -top ev_sb_fv

[files]
../../rtl/ev_pkg.sv
../../rtl/sb/ev_sb_core.sv
../../rtl/sb/ev_sb_chk.sv
ev_sb_fv.sv
