# Unbounded step of the equivalence of ev_lsu_ag and a mutated copy: the miter as an AIGER
# model for ABC's dprove. Every register without a reset starts at zero in both copies, so
# the two start in one state; the model flow is the one SymbiYosys uses.
read_slang -G STORE=@STORE@ @ROOT@/rtl/ev_pkg.sv @ROOT@/rtl/lsu/ev_lsu_pkg.sv @ROOT@/rtl/if/ev_xlat_if.sv @ROOT@/rtl/lsu/ev_lsu_ag.sv @MUTANT@ @ROOT@/dv/mutants/equiv/ev_lsu_ag_miter.sv --top ev_lsu_ag_miter
prep -top ev_lsu_ag_miter
flatten
setundef -zero -init
hierarchy -smtcheck
scc -select
simplemap
select -clear
memory_nordff
async2sync
chformal -assume -early
opt_clean
formalff -setundef -clk2ff -ff2anyinit -hierarchy
chformal -live -fair -cover -remove
opt_clean
check
setundef -undriven -anyseq
opt -fast
delete */t:$print
formalff -assume
flatten
setundef -undriven -anyseq
setattr -unset keep
delete -output
opt -full
techmap
opt -fast
memory_map -formal
formalff -clk2ff -ff2anyinit
simplemap
dffunmap
aigmap
opt_clean
write_aiger -I -B -zinit -no-startoffset @AIGER@
