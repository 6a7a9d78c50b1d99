`verilator_config

// the 32 fused multiply-add units stay separate classes, which halves the C++ of the full build
no_inline -module "mpim_lanes_slice"
no_inline -module "mpim_lanes_fma"
no_inline -module "mpim_fma_path"
