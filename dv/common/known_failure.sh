# Known-failure rows of the test runners, sourced by each runner.

# A row is "KEY error /ERE/ REASON" for every seed or "KEY seed N error /ERE/
# REASON" for one seed, and the ERE holds no slash. A listed run is a known
# failure only if the bench exits with 1 after its FAIL line, and every ERROR
# line matches the ERE and there is at least one. An assertion, a watchdog,
# hang or time-out, an early stop, a crash, a check that did not run or an
# error count that differs from the ERROR lines fails it. A row that does not
# parse fails every run.

# Prints the first row of LIST that is neither blank nor a row of a KEY that
# matches KEY_ERE, or one of the runner's EXTRA forms before its reason
known_bad_row() {
  grep -Evx "|$1 ((seed [0-9]+ )?error /[^/]+/${3:+|$3}) [^ ].*" "$2" 2>/dev/null | head -n 1
}

# Sets row, pattern and reason from the row of KEY for SEED in LIST, where
# KEY is the row's leading words, and fails when the row's ERE does not parse
known_row() {
  row=$(grep -m 1 "^$1 seed $3 error /" "$2" 2>/dev/null)
  [ -n "$row" ] || row=$(grep -m 1 "^$1 error /" "$2" 2>/dev/null)
  pattern=$(printf '%s\n' "$row" | sed 's|^[^/]*/\([^/]*\)/ .*|\1|')
  reason=$(printf '%s\n' "$row" | sed 's|^[^/]*/[^/]*/ ||')
  [ -n "$row" ] || return 0
  echo | grep -Eq -- "$pattern" 2>/dev/null
  [ $? -le 1 ]
}

# Prints why the run in LOG that exited with STATUS is not the failure its
# row's pattern names, then the first offending lines, or nothing when it
# is. FAIL_LINE is the ERE of the bench's last line on a failure,
# ERROR_START the ERE of the start of one of its error lines, and COUNT the
# sed expression that takes the error count from that last line. Lines that
# match UNEXPECTED (an assertion, a watchdog, a crash) fail every listed run.
known_mismatch() {
  known_log=$1
  known_status=$2
  fail_line=$3
  error_start=$4
  count=$5
  if [ "$known_status" -ne 1 ]; then
    echo "exit $known_status, not 1"
    tail -n 3 "$known_log"
  elif ! tail -n 1 "$known_log" | grep -Eq "$fail_line"; then
    echo "last line is not the FAIL line"
    tail -n 3 "$known_log"
  elif grep -Eq "$unexpected" "$known_log"; then
    echo "assertion, watchdog, hang, time-out, early stop, crash or check not run"
    grep -E -m 12 "$unexpected" "$known_log"
  elif ! grep -q "ERROR" "$known_log"; then
    echo "no ERROR line"
  elif grep "ERROR" "$known_log" | grep -Evq -- "$pattern"; then
    echo "ERROR lines outside /$pattern/"
    grep "ERROR" "$known_log" | grep -Ev -- "$pattern" | head -n 12
  elif [ "$(grep -Ec "$error_start" "$known_log")" -ne "$(tail -n 1 "$known_log" | sed "$count")" ]; then
    echo "error count of the FAIL line differs from the ERROR lines"
  fi
}
