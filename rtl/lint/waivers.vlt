`verilator_config

// The package holds both build structs and widths that not every build reads
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mxl_pkg.sv"
// Address-map helpers take the whole line address and read a field of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/mxl_pkg.sv" -match "*function variable*"
// Assertions disable on the asynchronous reset, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
// The synchronizer's last flop is the block reset, read by flops and by assertions
lint_off -rule SYNCASYNCNET -file "*rtl/common/mxl_sync_cell.sv"
