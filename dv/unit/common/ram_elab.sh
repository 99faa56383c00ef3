#!/usr/bin/env bash
set -euo pipefail

outdir=$1
shift
rtl=()
while [[ $# -gt 0 && $1 != "--" ]]; do
  rtl+=("$1")
  shift
done
shift
models=("$@")

blackboxes=()
for model in "${models[@]}"; do
  name=$(basename "$model" .sv)
  [[ $name == fake* ]] && blackboxes+=(--blackboxed-module "$name")
done

# Wrapper, depth, width, macro and the number of macros the plan expects
shapes=(
  "sp 16384 266 fakeram7_2048x39 56"
  "sp 1024 448 fakeram7_256x256 8"
  "sp 600 70 fakeram7_256x32 9"
  "1r1w 48 576 fakeregfile_64x64 9"
  "1r1w 1024 16 fakeregfile_128x64 8"
  "1r1w 16 580 fakeregfile_32x46 13"
  "1r1w 64 256 fakeregfile_64x64 4"
  "sp 64 32 - 0"
  "1r1w 32 100 - 0"
)

export TMPDIR=/tmp
failed=0
for shape in "${shapes[@]}"; do
  read -r kind depth width macro count <<<"$shape"
  top=mxl_ram_$kind
  log=$outdir/${top}_${depth}x${width}.log
  if ! yosys -q -l "$log" -p "read_slang -DSYNTHESIS ${rtl[*]} ${models[*]} --top $top \
      -G Depth=$depth -G Width=$width ${blackboxes[*]}; hierarchy -top $top; proc; \
      check -assert; select -assert-none t:\$dlatch t:\$adlatch; flatten; tee -o $log.stat stat" \
      >/dev/null; then
    echo "ram_elab: $top ${depth}x${width} failed in yosys, see $log"
    failed=1
    continue
  fi
  found=$(grep -cE '^\s+[0-9]+\s+fake' "$log.stat" || true)
  if [[ $macro == "-" ]]; then
    if [[ $found -ne 0 ]]; then
      echo "ram_elab: $top ${depth}x${width} should be flops but uses macros"
      failed=1
    else
      echo "ram_elab: $top ${depth}x${width} is flops"
    fi
  elif ! grep -qE "^\s+$count\s+$macro\$" "$log.stat" || [[ $found -ne 1 ]]; then
    echo "ram_elab: $top ${depth}x${width} is not $count x $macro"
    grep -E '^\s+[0-9]+\s+fake' "$log.stat" || true
    failed=1
  else
    echo "ram_elab: $top ${depth}x${width} is $count x $macro"
  fi
done
exit $failed
