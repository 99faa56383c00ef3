#!/usr/bin/env bash
# Runs one SymbiYosys proof and passes only if every task of it passed.
# Usage: run_sby.sh <proof.sby> <work folder> <wall-clock limit in seconds>
set -u

if [ $# -ne 3 ]; then
  echo "run_sby.sh: expected one .sby file, a work folder and a limit, got: $*"
  exit 1
fi
sby_file=$1
work=$2
limit=$3
name=$(basename "$sby_file" .sby)

for tool in sby yosys; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal-$name: $tool not found"
    exit 1
  fi
done
if [ ! -f "$sby_file" ]; then
  echo "formal-$name: $sby_file not found"
  exit 1
fi

# RUN
rm -rf "$work"
mkdir -p "$work"
start=$(date +%s)
timeout "$limit" sby -f --prefix "$work/run" "$sby_file" > "$work/sby.log" 2>&1
status=$?
elapsed=$(($(date +%s) - start))
if [ $status -eq 124 ]; then
  echo "formal-$name: wall-clock time-out after $limit s"
fi

# VERDICT
# sby prints one DONE line per task. Every default task, or the single run of
# a file without tasks, must have printed one with PASS, even when sby itself
# returned zero.
tasks=$(sby --dumpdefaults "$sby_file" | wc -l)
if [ "$tasks" -eq 0 ]; then
  tasks=1
fi
grep -E "summary: |DONE \(" "$work/sby.log" | sed 's/^SBY *[0-9:]* //'
pass_lines=$(grep -cE "DONE \(PASS, rc=0\)" "$work/sby.log")
if [ $status -ne 0 ] || [ "$pass_lines" -ne "$tasks" ]; then
  echo "formal-$name: FAIL (sby status $status, $pass_lines of $tasks tasks passed, $elapsed s)," \
    "log in $work/sby.log"
  exit 1
fi
echo "formal-$name: PASS ($tasks tasks, $elapsed s)"
