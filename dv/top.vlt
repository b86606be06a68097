`verilator_config
// Lane units as classes of their own
// Inlined, every unit of the four lanes was emitted and compiled four times in the root class.
// Kept apart, the lanes share one class per unit. The register file's LANE parameter still
// gives each lane its own ev_vrf class, and the reduction unit's FMA, with other parameters,
// has its own ev_fma class.
no_inline -module "ev_fma"
no_inline -module "ev_ialu"
no_inline -module "ev_cvt"
no_inline -module "ev_fdiv"
no_inline -module "ev_vrf"
no_inline -module "ev_lane_red"
no_inline -module "ev_lane_issue"
