#!/usr/bin/env bash
# Run one test on Poppy
#
# Usage: tools/sim.sh FILELIST TOP SEED BUILD_DIR [--random-init=MODULE] [ARGS...]
#
# --random-init=MODULE starts every instance of MODULE from random two-state
# values drawn from SEED. Other arguments (plusargs, +define+, -G) go to the
# simulator unchanged. SIM_CACHE_DIR names the folder where compiled designs
# are kept between runs (build/sim_cache by default, empty to keep none). The
# simulator reuses a compiled design only when the file list path and every
# source are unchanged.
set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 FILELIST TOP SEED BUILD_DIR [--random-init=MODULE] [ARGS...]" >&2
  exit 2
fi

filelist=$1
top=$2
seed=$3
build_dir=$4
shift 4

# split our own options from the simulator's
sim_args=()
random_modules=()
for arg in "$@"; do
  case $arg in
    --random-init=*) random_modules+=("${arg#--random-init=}") ;;
    *) sim_args+=("$arg") ;;
  esac
done

if [ ! -f "$filelist" ]; then
  echo "sim: file list $filelist not found" >&2
  exit 1
fi
if ! command -v poppy > /dev/null; then
  echo "sim: poppy is not on PATH" >&2
  exit 1
fi

mkdir -p "$build_dir"
log=$build_dir/sim.log

cmd=(poppy sim -f "$filelist" --top "$top" --seed "$seed")
cache_dir=${SIM_CACHE_DIR-build/sim_cache}
if [ -n "$cache_dir" ]; then
  mkdir -p "$cache_dir"
  cmd+=(--cache "$cache_dir")
fi
for module in "${random_modules[@]}"; do
  cmd+=(--two-state="random:$seed" --two-state-module "$module")
done
cmd+=("${sim_args[@]}")

echo "${cmd[*]}" > "$build_dir/sim.cmd"
set +e
"${cmd[@]}" > "$log" 2>&1 < /dev/null
status=$?
set -e

# Poppy reports $error, $fatal and failed assertions as ERROR or FATAL lines.
error_line=$(grep -m1 -E '^(ERROR|FATAL)|: error:|^Error' "$log" || true)
# Poppy appends a summary of repeated warnings after the test's own output.
last_line=$(grep -v -E '^[[:space:]]*$|^poppy: warning: [0-9]+ more like' "$log" | tail -n 1 || true)

# Record a verdict for scripts that must tell a build fault from a failed check:
# compile and elaboration faults read FILE:LINE: error:, run-time checks
# ERROR: or FATAL: at the start of a line.
build_line=$(grep -m1 -E '(^|: )error:' "$log" | grep -v -E '^(ERROR|FATAL)|TEST FAILED' || true)
check_line=$(grep -m1 -E '^(ERROR|FATAL)\b|TEST FAILED' "$log" || true)
if [ "$status" -eq 0 ] && [ -z "$error_line" ] && [ "$last_line" = "TEST PASSED" ]; then
  printf 'passed\n' > "$build_dir/sim.verdict"
elif [ -n "$build_line" ]; then
  printf 'build-error\t%s\n' "$build_line" > "$build_dir/sim.verdict"
elif [ -n "$check_line" ]; then
  printf 'check-failed\t%s\n' "$check_line" > "$build_dir/sim.verdict"
else
  printf 'other\t%s\n' "$last_line" > "$build_dir/sim.verdict"
fi

if [ "$status" -ne 0 ] || [ -n "$error_line" ] || [ "$last_line" != "TEST PASSED" ]; then
  if [ -n "$error_line" ]; then
    reason=$error_line
  elif [[ $last_line == "TEST FAILED"* ]]; then
    reason=$last_line
  elif [ "$status" -ne 0 ]; then
    reason="simulator exited with $status: $last_line"
  else
    reason="no TEST PASSED line: $last_line"
  fi
  echo "sim: FAIL $top seed $seed: $reason (log $log)" >&2
  exit 1
fi

echo "sim: PASS $top seed $seed (log $log)"
