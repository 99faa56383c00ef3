#!/bin/sh
binary=$1
variant=$2
test=$3
seed=$4
known=$5
log=$6

# Lines that no known failure may have
unexpected='%Error|%Fatal|Assertion|assertion|watchdog|never completed|Aborting|terminate called|Segmentation'

# KNOWN-FAILURE ROW
# The key of a row is "VARIANT TEST".
. "$(dirname "$0")/../../common/known_failure.sh"
bad=$(known_bad_row '(full|layout) [a-z0-9_]+' "$known")
if [ -n "$bad" ]; then
  echo "ctrl $variant $test seed $seed: FAIL, row of $known does not parse: $bad"
  exit 1
fi
if ! known_row "$variant $test" "$known" "$seed"; then
  echo "ctrl $variant $test seed $seed: FAIL, pattern of row does not parse: $row"
  exit 1
fi

timeout 60 "$binary" +test="$test" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1
status=$?


if [ -n "$row" ]; then
  if [ "$status" -eq 0 ]; then
    echo "ctrl $variant $test seed $seed: passes but is listed as a known failure"
    exit 1
  fi
  why=$(known_mismatch "$log" "$status" "^ctrl: FAIL \([0-9]+ errors, seed [0-9]+\)$" "^ctrl: ERROR at cycle " \
    's/.*(\([0-9]*\) errors.*/\1/')
  if [ -z "$why" ]; then
    echo "ctrl $variant $test seed $seed: known failure, $reason"
    exit 0
  fi
  echo "ctrl $variant $test seed $seed: listed as a known failure, but $why"
elif [ "$status" -ne 0 ]; then
  grep -m 10 "ERROR\|%Error\|Assertion" "$log"
fi

if [ "$status" -ne 0 ]; then
  [ "$status" -eq 124 ] && echo "ctrl $variant $test seed $seed: wall-clock time-out after 60 s"
  echo "ctrl $variant $test seed $seed: FAIL (exit $status, log $log)"
  exit 1
fi
tail -n 1 "$log"
