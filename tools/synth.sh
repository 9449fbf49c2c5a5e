#!/usr/bin/env bash
# Synthesize one top on the ASAP7 slow corner
#
# Usage: tools/synth.sh FILELIST TOP BUILD_DIR
#
# SYNTH_THREADS sets the thread count (2 by default), SDC the constraints,
# SYNTH_MEMORY_MAX_BITS the largest array built from flops (4096 by default,
# as in the OpenROAD flow) and SYNTH_PARAMETERS the parameters of the top
# (NAME=VALUE words). With SYNTH_REQUIRE_TIMING=1 the run fails unless the
# estimate meets the clock.
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 FILELIST TOP BUILD_DIR" >&2
  exit 2
fi

tools_dir=$(cd "$(dirname "$0")" && pwd)
filelist=$1
top=$2
build_dir=$3
sdc=${SDC:-$tools_dir/../syn/bsr.sdc}
threads=${SYNTH_THREADS:-2}
memory_bits=${SYNTH_MEMORY_MAX_BITS:-4096}
lib_dir=${FLOW_HOME:?FLOW_HOME must point at the flow scripts}/platforms/asap7/lib/NLDM

command -v gatesyn > /dev/null || {
  echo "synth: gatesyn is not on PATH" >&2
  exit 1
}

# Standard cells come first because the first library sets the time unit
# (ps), and the macro libraries, which are in ns, follow.
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
for macro in "$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib; do
  libs+=("$macro")
done
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || {
    echo "synth: library $lib not found" >&2
    exit 1
  }
done

# Start from an empty folder so that no old report is read as new
rm -rf "$build_dir"
mkdir -p "$build_dir"
printf '%s\n' "${libs[@]}" > "$build_dir/libs.txt"

echo "synth: $top from $filelist into $build_dir ($threads threads, flop arrays up to $memory_bits bits)"
if [ -n "${SYNTH_PARAMETERS:-}" ]; then
  echo "synth: parameters $SYNTH_PARAMETERS"
fi
start=$(date +%s)
status=0
gatesyn "$tools_dir/synth.tcl" "$filelist" "$top" "$build_dir" "$sdc" "$threads" "$memory_bits" "${libs[@]}" \
  < /dev/null > "$build_dir/synth.log" 2>&1 || status=$?
echo "synth: $top took $(($(date +%s) - start)) s"
if [ "$status" -ne 0 ] || [ ! -s "$build_dir/$top.v" ]; then
  tail -n 20 "$build_dir/synth.log" >&2
  echo "synth: FAIL $top (exit $status, log $build_dir/synth.log)" >&2
  exit 1
fi
grep -E '\[FLOW-04[0-9]\]' "$build_dir/synth.log" || true

# Judge the timing estimate when asked to
if [ "${SYNTH_REQUIRE_TIMING:-0}" = 1 ]; then
  estimate=$(grep -E '\[FLOW-040\]' "$build_dir/synth.log" | tail -n 1 || true)
  if [ -z "$estimate" ]; then
    echo "synth: FAIL $top: the log has no timing estimate (FLOW-040)" >&2
    exit 1
  fi
  if grep -q -E '\[FLOW-042\]' "$build_dir/synth.log"; then
    echo "synth: FAIL $top: the clock was relaxed (FLOW-042)" >&2
    exit 1
  fi
  if ! [[ $estimate =~ is\ met\ with\ ([0-9.]+)\ ps\ to\ spare ]]; then
    echo "synth: FAIL $top: the estimate misses the clock" >&2
    exit 1
  fi
  echo "synth: $top meets the clock with ${BASH_REMATCH[1]} ps to spare"
fi
echo "synth: PASS $top (netlist $build_dir/$top.v)"
