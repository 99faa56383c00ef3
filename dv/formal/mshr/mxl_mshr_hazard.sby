[tasks]
bmc4: big default
bmc2: little default
pdr2: little
reach: big
progress:
# k-induction at two MSHRs, closed by the state invariants of the checker and
# of this harness
induct2: default

[options]
bmc4: mode bmc
bmc4: depth 16
bmc2: mode bmc
bmc2: depth 17
pdr2: mode prove
reach: mode cover
reach: depth 20
progress: mode prove
induct2: mode prove
induct2: depth 3
~induct2: timeout 1500
induct2: timeout 600

[engines]
bmc4: abc bmc3
bmc2: abc bmc3
pdr2: abc pdr
reach: smtbmc yices
progress: abc pdr
induct2: smtbmc yices

[script]
big: read_slang -D MXL_LAYOUT -D SYNTHESIS -D FORMAL --top mxl_mshr_hazard_env mxl_pkg.sv mxl_slice_pkg.sv mxl_fifo.sv mxl_mshr_done.sv mxl_mshr_file.sv mxl_mshr_merge_buf.sv mxl_mshr_fill.sv mxl_mshr_wlist.sv mxl_ram_1r1w.sv mxl_mshr_checker.sv mxl_mshr_hazard_env.sv
little: read_slang -D MXL_FORMAL_SMALL -D MXL_LAYOUT -D SYNTHESIS -D FORMAL --top mxl_mshr_hazard_env mxl_pkg.sv mxl_slice_pkg.sv mxl_fifo.sv mxl_mshr_done.sv mxl_mshr_file.sv mxl_mshr_merge_buf.sv mxl_mshr_fill.sv mxl_mshr_wlist.sv mxl_ram_1r1w.sv mxl_mshr_checker.sv mxl_mshr_hazard_env.sv
induct2: read_slang -G Invariants=1 -D MXL_FORMAL_SMALL -D MXL_LAYOUT -D SYNTHESIS -D FORMAL --top mxl_mshr_hazard_env mxl_pkg.sv mxl_slice_pkg.sv mxl_fifo.sv mxl_mshr_done.sv mxl_mshr_file.sv mxl_mshr_merge_buf.sv mxl_mshr_fill.sv mxl_mshr_wlist.sv mxl_ram_1r1w.sv mxl_mshr_checker.sv mxl_mshr_hazard_env.sv
progress: read_slang -G Fair=1 -D MXL_FORMAL_SMALL -D MXL_LAYOUT -D SYNTHESIS -D FORMAL --top mxl_mshr_hazard_env mxl_pkg.sv mxl_slice_pkg.sv mxl_fifo.sv mxl_mshr_done.sv mxl_mshr_file.sv mxl_mshr_merge_buf.sv mxl_mshr_fill.sv mxl_mshr_wlist.sv mxl_ram_1r1w.sv mxl_mshr_checker.sv mxl_mshr_hazard_env.sv
prep -top mxl_mshr_hazard_env

[files]
rtl/pkg/mxl_pkg.sv
rtl/slice/mxl_slice_pkg.sv
rtl/common/mxl_fifo.sv
rtl/slice/mxl_mshr_done.sv
rtl/slice/mxl_mshr_file.sv
rtl/slice/mxl_mshr_merge_buf.sv
rtl/slice/mxl_mshr_fill.sv
rtl/slice/mxl_mshr_wlist.sv
dv/formal/mshr/mxl_ram_1r1w.sv
dv/formal/mshr/mxl_mshr_checker.sv
dv/formal/mshr/mxl_mshr_hazard_env.sv
