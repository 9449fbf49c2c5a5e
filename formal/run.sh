#!/usr/bin/env bash
# Run every formal proof
#
# Usage: formal/run.sh [NAME...]
#
# Runs formal/NAME/NAME.sby for each folder under formal/ (or only the names
# given) in build/formal/NAME. A proof passes only when sby ends with
# DONE (PASS). A failure, an error, a time-out or a missing tool fails the run.
# FORMAL_TIME_LIMIT sets the limit for one proof in seconds (default 600).
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
limit=${FORMAL_TIME_LIMIT:-600}
build=build/formal

# check the tools first
for tool in sby yosys yosys-abc yices-smt2; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: FAIL: $tool is not on PATH"
    exit 1
  fi
done

if [ $# -gt 0 ]; then
  names=("$@")
else
  names=()
  for dir in formal/*/; do
    name=$(basename "$dir")
    [ "$name" = common ] && continue
    names+=("$name")
  done
fi

if [ ${#names[@]} -eq 0 ]; then
  echo "formal: FAIL: no proofs found"
  exit 1
fi

mkdir -p "$build"
passed=0
failed=0
failures=()

for name in "${names[@]}"; do
  config=formal/$name/$name.sby
  if [ ! -f "$config" ]; then
    echo "formal: FAIL $name: $config not found"
    failed=$((failed + 1))
    failures+=("$name")
    continue
  fi

  mode=$(awk '$1 == "mode" {print $2}' "$config")
  depth=$(awk '$1 == "depth" {print $2}' "$config")
  kind=$mode
  [ "$mode" = bmc ] && kind="bmc depth ${depth:-20}"
  echo "formal: running $name ($kind)"

  start=$(date +%s)
  timeout "$limit" sby -f -d "$build/$name" "$config" > "$build/$name.log" 2>&1 < /dev/null
  status=$?
  seconds=$(($(date +%s) - start))
  done_line=$(grep -E '\] DONE \(' "$build/$name.log" | tail -n 1)

  if [ $status -eq 124 ]; then
    reason="time-out after $limit s"
  elif [ $status -ne 0 ]; then
    reason=$(grep -E 'failed assertion|ERROR|Error' "$build/$name.log" | head -n 3 | sed 's/^SBY [0-9:]* //' | tr '\n' ' ')
    reason=${reason:-"sby exited with $status"}
  elif [[ $done_line != *"DONE (PASS"* ]]; then
    reason="no PASS result: ${done_line:-no DONE line}"
  else
    reason=
  fi

  if [ -z "$reason" ]; then
    echo "formal: PASS $name ($kind, $seconds s)"
    passed=$((passed + 1))
  else
    echo "formal: FAIL $name ($kind, $seconds s): $reason (log $build/$name.log)"
    failed=$((failed + 1))
    failures+=("$name")
  fi
done

if [ $failed -ne 0 ]; then
  echo "formal: failed proofs: ${failures[*]}"
fi
echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ]
