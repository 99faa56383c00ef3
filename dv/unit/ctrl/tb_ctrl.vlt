`verilator_config

// The counter wrap test adds to a counter's RAM word once no fold of it is in flight
public_flat_rd -module "mxl_ctrl_counters" -var "f1_valid_q"
public_flat_rd -module "mxl_ctrl_counters" -var "f1_addr_q"
public_flat_rd -module "mxl_ctrl_counters" -var "f2_valid_q"
public_flat_rd -module "mxl_ctrl_counters" -var "f2_addr_q"
public_flat_rd -module "mxl_ctrl_counters" -var "f3_valid_q"
public_flat_rd -module "mxl_ctrl_counters" -var "f3_addr_q"
public_flat_rd -module "mxl_ctrl_counters" -var "zero_q"
