#!/bin/sh
# Usage: run_test.sh BINARY TEST "SEEDS" KNOWN_LIST LOG_DIR [measure]
# TOP_PLUSARGS in the environment is added to every run's command line.
# A known-failure line is "TEST REASON" for every seed, "TEST seed N REASON"
# for one seed, or "TEST target REASON" for a measurement whose target is
# missed. A missed target fails its run unless it is listed, and so does a
# measurement that prints no figure.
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

mkdir -p "$logs"
[ -x "$binary" ] || { echo "top $test: FAIL, no binary $binary"; exit 1; }
status_all=0
target_reason=$(grep "^$test target " "$known" 2>/dev/null | cut -d' ' -f3-)

for seed in $seeds; do
  reason=$(grep "^$test seed $seed " "$known" 2>/dev/null | cut -d' ' -f4-)
  [ -n "$reason" ] || reason=$(grep "^$test " "$known" 2>/dev/null | grep -v "^$test seed \|^$test target " | cut -d' ' -f2-)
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
  if [ "$status" -eq 0 ]; then
    echo "$(tail -n 1 "$log") in $elapsed s"
    [ -n "$reason" ] && echo "top $test seed $seed: PASSES but is listed as a known failure ($known)"
  elif [ -n "$reason" ]; then
    echo "top $test seed $seed: known failure, $reason"
  else
    grep -m 12 "ERROR\|%Error\|Assertion" "$log"
    [ "$status" -eq 124 ] && echo "top $test seed $seed: wall-clock time-out after $limit s"
    echo "top $test seed $seed: FAIL (exit $status after $elapsed s, log $log)"
    status_all=1
    [ -z "$FAIL_FAST" ] || exit 1
  fi
done
exit $status_all
