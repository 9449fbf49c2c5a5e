#!/usr/bin/env bash
# Prove one synthesized unit equal to its RTL
#
# Usage: tools/equiv_unit.sh FILELIST TOP BUILD_DIR
#
# Synthesizes TOP with tools/synth.sh, keeping the inner stages and a word-level
# reference of the RTL, then runs eqcheck on the netlist against the
# reference in BUILD_DIR/check. EQUIV_WALL sets the wall-clock budget in
# seconds (1800 by default). Only exit status 0 of eqcheck passes; no answer
# (2) or any other status fails.
set -euo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 FILELIST TOP BUILD_DIR" >&2
  exit 2
fi

tools_dir=$(cd "$(dirname "$0")" && pwd)
filelist=$1
top=$2
build_dir=$3

# eqcheck refuses linked paths and inputs in its own folder
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd -P)
check_dir=$build_dir/check
synth_dir=$build_dir/synth

# synthesize with the stages and the reference
echo "equiv: synthesizing $top"
SYNTH_THREADS=${SYNTH_THREADS:-1} EQUIV_STAGES=$check_dir/in/stages EQUIV_REFERENCE=$check_dir/in/ref.v \
  "$tools_dir/synth.sh" "$filelist" "$top" "$synth_dir"
"$tools_dir/equiv_netlist.sh" "$check_dir" "$top" "$synth_dir/$top.v" "$synth_dir/libs.txt"
