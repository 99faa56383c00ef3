[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top mxl_rob_equiv mxl_pkg.sv mxl_ram_pkg.sv mxl_rr_arb.sv mxl_ram_array.sv mxl_ram_1r1w_macro.sv mxl_ram_1r1w_tiles.sv mxl_ram_1r1w.sv mxl_rob_write.sv mxl_rob.sv mxl_rob_mutant.sv mxl_rob_equiv.sv
prep -top mxl_rob_equiv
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
@MUTANT@
dv/formal/mutants/mxl_rob_equiv.sv
