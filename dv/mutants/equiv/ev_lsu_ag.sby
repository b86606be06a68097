# Bounded equivalence of ev_lsu_ag and a mutated copy: equal outputs over the first eight
# cycles from reset, every register free at power-up. dv/mutants/equiv.py fills in the paths.
[tasks]
load
store

[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
load: read_slang -G STORE=0 ev_pkg.sv ev_lsu_pkg.sv ev_xlat_if.sv ev_lsu_ag.sv mutant.sv ev_lsu_ag_miter.sv --top ev_lsu_ag_miter
store: read_slang -G STORE=1 ev_pkg.sv ev_lsu_pkg.sv ev_xlat_if.sv ev_lsu_ag.sv mutant.sv ev_lsu_ag_miter.sv --top ev_lsu_ag_miter
prep -top ev_lsu_ag_miter
flatten

[files]
ev_pkg.sv @ROOT@/rtl/ev_pkg.sv
ev_lsu_pkg.sv @ROOT@/rtl/lsu/ev_lsu_pkg.sv
ev_xlat_if.sv @ROOT@/rtl/if/ev_xlat_if.sv
ev_lsu_ag.sv @ROOT@/rtl/lsu/ev_lsu_ag.sv
mutant.sv @MUTANT@
ev_lsu_ag_miter.sv @ROOT@/dv/mutants/equiv/ev_lsu_ag_miter.sv
