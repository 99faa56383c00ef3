[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D MXL_LAYOUT -D SYNTHESIS --top mxl_slice_walk_equiv mxl_pkg.sv mxl_slice_pkg.sv mxl_fifo.sv mxl_slice_walk.sv mxl_slice_walk_mutant.sv mxl_slice_walk_equiv.sv
prep -top mxl_slice_walk_equiv

[files]
rtl/pkg/mxl_pkg.sv
rtl/slice/mxl_slice_pkg.sv
rtl/common/mxl_fifo.sv
rtl/slice/mxl_slice_walk.sv
@MUTANT@
dv/formal/mutants/mxl_slice_walk_equiv.sv
