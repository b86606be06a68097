`verilator_config
// Testbench code carries no line coverage points; the report counts rtl/ only
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"

// Every bit of a generate loop with a ?: gets its own pair of branch points, and inlined
// into each lane those points made the ev_red testbench compile for over half an hour. As
// modules of their own, the bit-level blocks are compiled once and shared by every instance.
no_inline -module "ev_fma_segshift"
no_inline -module "ev_fma_lopfix"
no_inline -module "ev_fma_mul"
no_inline -module "ev_fma_round"
no_inline -module "ev_fma_unpack"
no_inline -module "ev_lzc"
no_inline -module "ev_ialu_shr"
no_inline -module "ev_ialu_shl"
no_inline -module "ev_cvt_conv"
no_inline -module "ev_cvt_fpops"
