`verilator_config

// Units with several instances keep one class each, so their code is compiled once and not
// once per instance. The other large units stay apart to keep the compiler jobs balanced.
no_inline -module "rpe_parse_stage"
no_inline -module "rpe_lane_tail"
no_inline -module "rpe_xmatch"
no_inline -module "rpe_lane_delay"
no_inline -module "rpe_ingress"
no_inline -module "rpe_egress"
no_inline -module "rpe_cfg"
no_inline -module "rpe_pass_handover"
