[tasks]
safe default
fair default
cover

[options]
safe: mode prove
fair: mode prove
cover: mode cover
cover: depth 12
timeout 1800

[engines]
safe: abc pdr
fair: abc pdr
cover: smtbmc yices

[script]
safe: read_slang -D SYNTHESIS -D FORMAL -G Depth=4 --top mxl_slice_inq_formal mxl_pkg.sv mxl_slice_pkg.sv mxl_slice_inq.sv mxl_slice_inq_formal.sv
fair: read_slang -D SYNTHESIS -D FORMAL -G Fair=1 -G NumSets=2 -G BusyRun=2 -G TakeBound=8 --top mxl_slice_inq_formal mxl_pkg.sv mxl_slice_pkg.sv mxl_slice_inq.sv mxl_slice_inq_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL -G Fair=1 -G NumSets=2 -G BusyRun=2 -G TakeBound=8 --top mxl_slice_inq_formal mxl_pkg.sv mxl_slice_pkg.sv mxl_slice_inq.sv mxl_slice_inq_formal.sv
prep -top mxl_slice_inq_formal
# The entries are read by the head choice that picks their own read address,
# which the SMT back end takes for a loop unless they become flops.
memory_map
opt -fast

[files]
rtl/pkg/mxl_pkg.sv
rtl/slice/mxl_slice_pkg.sv
rtl/slice/mxl_slice_inq.sv
dv/formal/inq/mxl_slice_inq_formal.sv
