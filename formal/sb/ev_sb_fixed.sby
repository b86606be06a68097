# Scoreboard hazard freedom at 4 IDs, 8 rows and two source slots, with the first of
# two progress ports counted from its read reports. induction is the unbounded proof
# (base case and induction step at depth 6), cover reaches an early release.
[tasks]
induction default
cover

[options]
induction: mode prove
induction: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL ev_pkg.sv ev_lane_pkg.sv ev_sb_core.sv ev_sb_chk.sv ev_sb_early_chk.sv ev_sb_fixed_fv.sv --top ev_sb_fixed_fv
prep -top ev_sb_fixed_fv

[files]
../../rtl/ev_pkg.sv
../../rtl/lane/ev_lane_pkg.sv
../../rtl/sb/ev_sb_core.sv
../../rtl/sb/ev_sb_chk.sv
../../rtl/sb/ev_sb_early_chk.sv
ev_sb_fixed_fv.sv
