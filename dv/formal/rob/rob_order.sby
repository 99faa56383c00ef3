[tasks]
reads bounded default
writes default
mixed bounded both
cover both
# The read side by k-induction, with the checker's read invariants and writes
# off. Not a default task, because its induction step has not finished.
induct

[options]
bounded: mode bmc
writes: mode prove
cover: mode cover
bounded: depth 11
cover: depth 11
writes: depth 4
induct: mode prove
induct: depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
reads: read_slang -D SYNTHESIS -G WriteTraffic=0 --top mxl_rob_formal mxl_pkg.sv mxl_ram_pkg.sv mxl_rr_arb.sv mxl_ram_array.sv mxl_ram_1r1w_macro.sv mxl_ram_1r1w_tiles.sv mxl_ram_1r1w.sv mxl_rob_write.sv mxl_rob.sv mxl_rob_checker.sv mxl_rob_formal.sv
writes: read_slang -D SYNTHESIS -G ReadTraffic=0 -G WriteInvariants=1 --top mxl_rob_formal mxl_pkg.sv mxl_ram_pkg.sv mxl_rr_arb.sv mxl_ram_array.sv mxl_ram_1r1w_macro.sv mxl_ram_1r1w_tiles.sv mxl_ram_1r1w.sv mxl_rob_write.sv mxl_rob.sv mxl_rob_checker.sv mxl_rob_formal.sv
induct: read_slang -D SYNTHESIS -G WriteTraffic=0 -G ReadInvariants=1 --top mxl_rob_formal mxl_pkg.sv mxl_ram_pkg.sv mxl_rr_arb.sv mxl_ram_array.sv mxl_ram_1r1w_macro.sv mxl_ram_1r1w_tiles.sv mxl_ram_1r1w.sv mxl_rob_write.sv mxl_rob.sv mxl_rob_checker.sv mxl_rob_formal.sv
both: read_slang -D SYNTHESIS --top mxl_rob_formal mxl_pkg.sv mxl_ram_pkg.sv mxl_rr_arb.sv mxl_ram_array.sv mxl_ram_1r1w_macro.sv mxl_ram_1r1w_tiles.sv mxl_ram_1r1w.sv mxl_rob_write.sv mxl_rob.sv mxl_rob_checker.sv mxl_rob_formal.sv
prep -top mxl_rob_formal
# The slot descriptors are read by the start arbiter that picks their own read
# address, which the SMT back end takes for a loop unless they become flops.
memory_map
opt -fast

[files]
rtl/pkg/mxl_pkg.sv
rtl/common/mxl_ram_pkg.sv
rtl/common/mxl_rr_arb.sv
rtl/common/mxl_ram_array.sv
rtl/common/mxl_ram_1r1w_macro.sv
rtl/common/mxl_ram_1r1w_tiles.sv
rtl/common/mxl_ram_1r1w.sv
rtl/ingress/mxl_rob_write.sv
rtl/ingress/mxl_rob.sv
dv/formal/rob/mxl_rob_checker.sv
dv/formal/rob/mxl_rob_formal.sv
