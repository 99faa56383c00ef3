#!/bin/sh
binary=$1
test=$2
seed=$3
known=$4
log=$5
label=${6:-$2}

# Lines that no known failure may have
unexpected='%Error|%Fatal|Assertion|assertion|watchdog|hang: |timed out|stopped early|Aborting|terminate called|Segmentation'

# KNOWN-FAILURE ROW
# The key of a row is the test's label.
. "$(dirname "$0")/../../common/known_failure.sh"
bad=$(known_bad_row '[a-z0-9_]+' "$known")
if [ -n "$bad" ]; then
  echo "slice $label seed $seed: FAIL, row of $known does not parse: $bad"
  exit 1
fi
if ! known_row "$label" "$known" "$seed"; then
  echo "slice $label seed $seed: FAIL, pattern of row does not parse: $row"
  exit 1
fi

mkdir -p "$(dirname "$log")"
start=$(date +%s)
timeout 300 "$binary" +test="$test" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1
status=$?
elapsed=$(($(date +%s) - start))


if [ -n "$row" ]; then
  if [ "$status" -eq 0 ]; then
    echo "slice $label seed $seed: PASSES but is listed as a known failure ($known)"
    exit 0
  fi
  why=$(known_mismatch "$log" "$status" "^FAIL $test seed $seed: [0-9]+ errors$" "^ERROR cycle " \
    's/.*: \([0-9]*\) errors$/\1/')
  if [ -z "$why" ]; then
    echo "slice $label seed $seed: known failure, $reason"
    exit 0
  fi
  echo "slice $label seed $seed: listed as a known failure, but $why"
elif [ "$status" -ne 0 ]; then
  grep -m 20 "ERROR\|%Error\|Assertion" "$log"
fi

if [ "$status" -ne 0 ]; then
  [ "$status" -eq 124 ] && echo "slice $label seed $seed: wall-clock time-out after 300 s"
  echo "slice $label seed $seed: FAIL (exit $status after $elapsed s, log $log)"
  exit 1
fi
tail -n 2 "$log"
echo "slice $label seed $seed: passed in $elapsed s"
