#!/usr/bin/env bash
# Elaborate a build in Yosys and fail on latches, loops, undriven or multiply driven nets.
set -euo pipefail
filelist=$1
top=$2
out=$3
mkdir -p "$(dirname "$out")"
export TMPDIR=/tmp
models=$(ls dv/models/*.v dv/models/*.sv 2>/dev/null | tr "\n" " " || true)
[ -n "$models" ] || { echo "elab: no macro models in dv/models"; exit 1; }
yosys -q -l "$out.log" -p "
  read_verilog -sv -lib $models;
  read_slang -DSYNTHESIS -f $filelist --top $top;
  hierarchy -check -top $top;
  proc;
  opt_clean;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*;
  check -assert -noinit;
  stat
" || { echo "elab: $filelist failed, see $out.log"; exit 1; }
echo "elab: $filelist clean"
