`verilator_config

// The counter wrap test deposits a value into the high part of a counter
public_flat_rw -module "mxl_ctrl_counters" -var "high_q"
