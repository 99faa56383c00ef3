[tasks]
prove default
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top mxl_mshr_wlist_formal mxl_pkg.sv mxl_slice_pkg.sv mxl_mshr_wlist.sv mxl_mshr_wlist_checker.sv mxl_mshr_wlist_formal.sv
prep -top mxl_mshr_wlist_formal

[files]
rtl/pkg/mxl_pkg.sv
rtl/slice/mxl_slice_pkg.sv
rtl/slice/mxl_mshr_wlist.sv
dv/formal/mshr/mxl_mshr_wlist_checker.sv
dv/formal/mshr/mxl_mshr_wlist_formal.sv
