#!/bin/sh
binary=$1
variant=$2
test=$3
seed=$4
known=$5
log=$6

timeout 60 "$binary" +test="$test" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1
status=$?
reason=$(grep "^$variant $test $seed " "$known" | cut -d' ' -f4-)

if [ -n "$reason" ]; then
  if [ "$status" -eq 0 ]; then
    echo "ctrl $variant $test seed $seed: passes but is listed as a known failure"
    exit 1
  fi
  echo "ctrl $variant $test seed $seed: known failure, $reason"
  exit 0
fi

if [ "$status" -ne 0 ]; then
  grep -m 10 "ERROR\|%Error\|Assertion" "$log"
  [ "$status" -eq 124 ] && echo "ctrl $variant $test seed $seed: wall-clock time-out after 60 s"
  echo "ctrl $variant $test seed $seed: FAIL (exit $status, log $log)"
  exit 1
fi
tail -n 1 "$log"
