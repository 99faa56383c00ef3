`verilator_config

// Units of the slice that do not depend on its index are kept as modules, so
// that the eight slices of the top bench share their code.
no_inline -module "mxl_slice_data"
no_inline -module "mxl_slice_intake"
no_inline -module "mxl_slice_source"
no_inline -module "mxl_slice_lookup"
no_inline -module "mxl_slice_mem"
no_inline -module "mxl_slice_err_log"
no_inline -module "mxl_mshr_file"
no_inline -module "mxl_replay_queue"
no_inline -module "mxl_wbb"
no_inline -module "mxl_wpt"
no_inline -module "mxl_quota"
no_inline -module "mxl_duel"
no_inline -module "mxl_tag_array"
no_inline -module "mxl_poison"
