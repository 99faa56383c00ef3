#!/bin/sh
# Usage: run_test.sh BINARY TEST "SEEDS" KNOWN_LIST LOG_DIR [measure]
# TOP_PLUSARGS in the environment is added to every run's command line.
# A known-failure row is keyed by TEST (dv/common/known_failure.sh), or is
# "TEST target REASON" for a measurement whose target is missed. A missed
# target fails its run unless it is listed, and so does a measurement that
# prints no figure.
binary=$1
test=$2
seeds=$3
known=$4
logs=$5
measure=$6

# The wall-clock limit only ends a hung run, because the cycle watchdog of the
# bench is its check. It allows for a loaded machine, on which the longest
# seed (about four CPU-minutes) took over 600 s.
limit=1800

# Lines that no known failure may have
unexpected='%Error|%Fatal|Assertion|watchdog|timed out|no handshake since|NOT RUN|Aborting|terminate called|Segmentation'

. "$(dirname "$0")/../common/known_failure.sh"

mkdir -p "$logs"
[ -x "$binary" ] || { echo "top $test: FAIL, no binary $binary"; exit 1; }
status_all=0

# KNOWN-FAILURE ROWS
bad=$(known_bad_row '[a-z0-9_]+' "$known" target)
if [ -n "$bad" ]; then
  echo "top $test: FAIL, row of $known does not parse: $bad"
  exit 1
fi
target_reason=$(grep "^$test target " "$known" 2>/dev/null | cut -d' ' -f3-)

for seed in $seeds; do
  if ! known_row "$test" "$known" "$seed"; then
    echo "top $test seed $seed: FAIL, pattern of row does not parse: $row"
    exit 1
  fi
  log=$logs/$test.$seed.log
  start=$(date +%s)
  timeout $limit "$binary" +test="$test" +verilator+rand+reset+2 +verilator+seed+"$seed" $TOP_PLUSARGS >"$log" 2>&1
  status=$?
  elapsed=$(($(date +%s) - start))
  if [ -n "$measure" ] && [ "$status" -eq 0 ] && ! grep -q "^MEASURE" "$log"; then
    echo "top $test seed $seed: no MEASURE line, so the figure was not measured"
    status=3
  fi
  grep "^MEASURE\|NOT RUN" "$log" | sed "s/MISSED$/MISSED (make test-top_$test)/"
  if grep -q "^MEASURE.*MISSED$" "$log"; then
    if [ -n "$target_reason" ]; then
      echo "top $test seed $seed: known missed target, $target_reason"
    else
      echo "top $test seed $seed: FAIL, target MISSED and not in $known"
      status_all=1
    fi
  elif [ -n "$target_reason" ] && [ "$status" -eq 0 ]; then
    echo "top $test seed $seed: every target met but a missed target is listed ($known)"
  fi
  why=
  [ -z "$row" ] || [ "$status" -eq 0 ] || why=$(known_mismatch "$log" "$status" \
    "^FAIL $test seed $seed after [0-9]+ cycles, [0-9]+ errors$" "^ERROR @" 's/.*, \([0-9]*\) errors$/\1/')
  if [ "$status" -eq 0 ]; then
    echo "$(tail -n 1 "$log") in $elapsed s"
    [ -n "$row" ] && echo "top $test seed $seed: PASSES but is listed as a known failure ($known)"
  elif [ -n "$row" ] && [ -z "$why" ]; then
    echo "top $test seed $seed: known failure, $reason"
  else
    if [ -n "$why" ]; then
      echo "top $test seed $seed: listed as a known failure, but $why"
    else
      grep -m 12 "ERROR\|%Error\|Assertion" "$log"
    fi
    [ "$status" -eq 124 ] && echo "top $test seed $seed: wall-clock time-out after $limit s"
    echo "top $test seed $seed: FAIL (exit $status after $elapsed s, log $log)"
    status_all=1
    [ -z "$FAIL_FAST" ] || exit 1
  fi
done
exit $status_all
