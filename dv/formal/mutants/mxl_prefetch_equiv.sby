[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top mxl_prefetch_equiv mxl_pkg.sv mxl_prefetch.sv mxl_prefetch_mutant.sv mxl_prefetch_equiv.sv
prep -top mxl_prefetch_equiv

[files]
rtl/pkg/mxl_pkg.sv
rtl/prefetch/mxl_prefetch.sv
@MUTANT@
dv/formal/mutants/mxl_prefetch_equiv.sv
