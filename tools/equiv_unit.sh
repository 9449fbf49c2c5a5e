#!/usr/bin/env bash
# Prove one synthesized unit equal to its RTL
#
# Usage: tools/equiv_unit.sh FILELIST TOP BUILD_DIR
#
# Synthesizes TOP with tools/synth.sh, keeping the inner stages and a word-level
# reference of the RTL, then runs eqcheck on the netlist against the
# reference in BUILD_DIR/check. EQUIV_WALL sets the wall-clock budget in
# seconds (1800 by default). Only exit status 0 of eqcheck passes; no answer
# (2) or any other status fails. The verdict (pass, fail or undecided) is
# also written to BUILD_DIR/verdict. SYNTH_PARAMETERS sets parameters of TOP.
# EQUIV_STEP=synth stops once the inputs of the check are written, and
# EQUIV_STEP=check runs the check on the inputs of an earlier synth step.
set -euo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 FILELIST TOP BUILD_DIR" >&2
  exit 2
fi

tools_dir=$(cd "$(dirname "$0")" && pwd)
filelist=$1
top=$2
build_dir=$3
wall=${EQUIV_WALL:-1800}
step=${EQUIV_STEP:-all}

command -v eqcheck > /dev/null || {
  echo "equiv: eqcheck is not on PATH" >&2
  exit 1
}

# eqcheck refuses linked paths and inputs in its own folder
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd -P)
check_dir=$build_dir/check
synth_dir=$build_dir/synth

# Record a failure until the check gives its own verdict
verdict=$build_dir/verdict
printf 'fail\tnot checked\n' > "$verdict"

if [ "$step" != check ]; then
  # synthesize with the stages and the reference
  echo "equiv: synthesizing $top"
  SYNTH_THREADS=${SYNTH_THREADS:-1} EQUIV_STAGES=$check_dir/in/stages EQUIV_REFERENCE=$check_dir/in/ref.v \
    "$tools_dir/synth.sh" "$filelist" "$top" "$synth_dir" || {
    printf 'fail\tsynthesis failed\n' > "$verdict"
    exit 1
  }
  rm -rf "$check_dir/in/net"
  mkdir -p "$check_dir/in/net"
  cp "$synth_dir/$top.v" "$check_dir/in/net/$top.v"
  for file in "$check_dir/in/ref.v" "$check_dir/in/ref.v.boxes"; do
    [ -s "$file" ] || {
      echo "equiv: FAIL $top: $file was not written" >&2
      printf 'fail\treference not written\n' > "$verdict"
      exit 1
    }
  done

  # job file, with the libraries of the synthesis run
  libs=""
  while read -r lib; do
    [ -n "$lib" ] && libs="$libs'$lib', "
  done < "$synth_dir/libs.txt"
  cat > "$check_dir/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net/$top.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'check.log'
budget_wall_s: $wall
threads: 1
JOB
fi

if [ "$step" = synth ]; then
  echo "equiv: inputs of $top written"
  exit 0
fi
[ -s "$check_dir/job.yaml" ] || {
  echo "equiv: FAIL $top: no job file in $check_dir" >&2
  exit 1
}

# Take the budget of this call, which may differ from the synth step's
sed -i "s/^budget_wall_s: .*/budget_wall_s: $wall/" "$check_dir/job.yaml"

echo "equiv: checking $top"
start=$(date +%s)
status=0
(cd "$check_dir" && eqcheck --config job.yaml < /dev/null > run.log 2>&1) || status=$?
seconds=$(($(date +%s) - start))
tail -n 5 "$check_dir/run.log"

# Exit 2 is no answer, which counts as a failure
case $status in
  0)
    printf 'pass\t%s s\n' "$seconds" > "$verdict"
    echo "equiv: PASS $top ($seconds s)"
    ;;
  2)
    printf 'undecided\t%s s, log %s\n' "$seconds" "$check_dir/run.log" > "$verdict"
    echo "equiv: UNDECIDED $top after $seconds s (log $check_dir/run.log)" >&2
    exit 1
    ;;
  *)
    printf 'fail\teqcheck exit %s, log %s\n' "$status" "$check_dir/run.log" > "$verdict"
    echo "equiv: FAIL $top (eqcheck exit $status, log $check_dir/run.log)" >&2
    exit 1
    ;;
esac
