#!/usr/bin/env bash
# Prove one synthesized unit equal to its RTL
set -euo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 FILELIST TOP BUILD_DIR" >&2
  exit 2
fi

tools_dir=$(cd "$(dirname "$0")" && pwd)
filelist=$1
top=$2
build_dir=$3
step=${EQUIV_STEP:-all}

# eqcheck refuses linked paths
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd -P)
check_dir=$build_dir/check
synth_dir=$build_dir/synth
verdict=$build_dir/verdict
printf 'fail\tnot checked\n' > "$verdict"

if [ "$step" != check ]; then
  # Synthesize with the stages and the reference
  echo "equiv: synthesizing $top"
  SYNTH_THREADS=${SYNTH_THREADS:-1} EQUIV_STAGES=$check_dir/in/stages EQUIV_REFERENCE=$check_dir/in/ref.v \
    "$tools_dir/synth.sh" "$filelist" "$top" "$synth_dir" || {
    printf 'fail\tsynthesis failed\n' > "$verdict"
    exit 1
  }
  for file in "$check_dir/in/ref.v" "$check_dir/in/ref.v.boxes"; do
    [ -s "$file" ] || {
      echo "equiv: FAIL $top: $file was not written" >&2
      printf 'fail\treference not written\n' > "$verdict"
      exit 1
    }
  done
fi

if [ "$step" = synth ]; then
  echo "equiv: inputs of $top written"
  exit 0
fi

# Check the netlist of this or an earlier synth step
"$tools_dir/equiv_netlist.sh" "$check_dir" "$top" "$synth_dir/$top.v" "$synth_dir/libs.txt" "$verdict"
