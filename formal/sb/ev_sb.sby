# Scoreboard hazard freedom at 4 IDs, 8 rows and two source slots. induction is the
# unbounded proof, bmc the bounded one at depth 9, prove the abc pdr run.
[tasks]
bmc default
induction
prove

[options]
bmc: mode bmc
bmc: depth 9
prove: mode prove
induction: mode prove
induction: depth 2

[engines]
bmc: abc bmc3
prove: abc pdr
induction: smtbmc bitwuzla

[script]
read_slang -D FORMAL ev_pkg.sv ev_sb_core.sv ev_sb_chk.sv ev_sb_fv.sv --top ev_sb_fv
prep -top ev_sb_fv

[files]
../../rtl/ev_pkg.sv
../../rtl/sb/ev_sb_core.sv
../../rtl/sb/ev_sb_chk.sv
ev_sb_fv.sv
