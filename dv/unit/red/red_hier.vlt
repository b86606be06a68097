`verilator_config
// Arithmetic blocks verilated once each and shared by the four lanes and the ordered-sum FMA.
// ev_fma, ev_ialu and ev_cvt themselves can't be blocks in Verilator 5.052: their tag_t type
// parameter stops a struct tag with an internal error, and a default tag is not replaced.
hier_block -module "ev_fma_lead"
hier_block -module "ev_fma_mul"
hier_block -module "ev_fma_add3"
hier_block -module "ev_fma_align"
hier_block -module "ev_ialu_mul"
hier_block -module "ev_ialu_alu"
hier_block -module "ev_cvt_conv"
hier_block -module "ev_cvt_fpops"
