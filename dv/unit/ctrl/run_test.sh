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
# A row is "VARIANT TEST error /ERE/ REASON" for every seed or "VARIANT TEST
# seed N error /ERE/ REASON" for one seed, and the ERE holds no slash. A listed
# run is a known failure only if the bench exits with 1 after its FAIL line,
# and every ERROR line matches the ERE and there is at least one. An
# assertion, a watchdog or time-out, a crash or an error count that differs
# from the ERROR lines fails it. A row that does not parse fails every run.
bad=$(grep -Evx '|(full|layout) [a-z0-9_]+ (seed [0-9]+ )?error /[^/]+/ [^ ].*' "$known" | head -n 1)
if [ -n "$bad" ]; then
  echo "ctrl $variant $test seed $seed: FAIL, row of $known does not parse: $bad"
  exit 1
fi
row=$(grep -m 1 "^$variant $test seed $seed error /" "$known")
[ -n "$row" ] || row=$(grep -m 1 "^$variant $test error /" "$known")
pattern=$(printf '%s\n' "$row" | sed 's|^[^/]*/\([^/]*\)/ .*|\1|')
reason=$(printf '%s\n' "$row" | sed 's|^[^/]*/[^/]*/ ||')
if [ -n "$row" ]; then
  echo | grep -Eq -- "$pattern" 2>/dev/null
  if [ $? -gt 1 ]; then
    echo "ctrl $variant $test seed $seed: FAIL, pattern of row does not parse: $row"
    exit 1
  fi
fi

timeout 60 "$binary" +test="$test" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1
status=$?

# Prints why a listed run is not the failure its row names, then the first
# offending lines, or nothing when it is
mismatch() {
  if [ "$status" -ne 1 ]; then
    echo "exit $status, not 1"
    tail -n 3 "$log"
  elif ! tail -n 1 "$log" | grep -Eq "^ctrl: FAIL \([0-9]+ errors, seed [0-9]+\)$"; then
    echo "last line is not the FAIL line"
    tail -n 3 "$log"
  elif grep -Eq "$unexpected" "$log"; then
    echo "assertion, watchdog, time-out or crash"
    grep -E -m 12 "$unexpected" "$log"
  elif ! grep -q "ERROR" "$log"; then
    echo "no ERROR line"
  elif grep "ERROR" "$log" | grep -Evq -- "$pattern"; then
    echo "ERROR lines outside /$pattern/"
    grep "ERROR" "$log" | grep -Ev -- "$pattern" | head -n 12
  elif [ "$(grep -c "^ctrl: ERROR at cycle " "$log")" -ne "$(tail -n 1 "$log" | sed 's/.*(\([0-9]*\) errors.*/\1/')" ]; then
    echo "error count of the FAIL line differs from the ERROR lines"
  fi
}

if [ -n "$row" ]; then
  if [ "$status" -eq 0 ]; then
    echo "ctrl $variant $test seed $seed: passes but is listed as a known failure"
    exit 1
  fi
  why=$(mismatch)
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
