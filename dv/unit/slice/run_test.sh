#!/bin/sh
binary=$1
test=$2
seed=$3
known=$4
log=$5
label=${6:-$2}

mkdir -p "$(dirname "$log")"
start=$(date +%s)
timeout 300 "$binary" +test="$test" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1
status=$?
elapsed=$(($(date +%s) - start))
reason=$(grep "^$label $seed " "$known" | cut -d' ' -f3-)

if [ -n "$reason" ]; then
  if [ "$status" -eq 0 ]; then
    echo "slice $label seed $seed: PASSES but is listed as a known failure ($known)"
  else
    echo "slice $label seed $seed: known failure, $reason"
  fi
  exit 0
fi

if [ "$status" -ne 0 ]; then
  grep -m 20 "ERROR\|%Error\|Assertion" "$log"
  [ "$status" -eq 124 ] && echo "slice $label seed $seed: wall-clock time-out after 300 s"
  echo "slice $label seed $seed: FAIL (exit $status after $elapsed s, log $log)"
  exit 1
fi
tail -n 2 "$log"
echo "slice $label seed $seed: passed in $elapsed s"
