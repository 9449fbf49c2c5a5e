#!/usr/bin/env bash
# Lay out one unit
set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: $0 FILELIST BUILD UNIT SIZE BUILD_DIR [NAME=VALUE...]" >&2
  exit 2
fi

tools_dir=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$tools_dir/.." && pwd)
filelist=$1
build=$2
unit=$3
size=$4
build_dir=$5
shift 5
parameters="$*"
cores=${NUM_CORES:-2}

command -v laypnr > /dev/null || {
  echo "pnr: laypnr is not on PATH" >&2
  exit 1
}
: "${FLOW_HOME:?FLOW_HOME must point at the flow scripts}"

# Start from an empty folder, with links resolved for eqcheck
rm -rf "$build_dir"
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd -P)
record=$build_dir/run.txt
{
  echo "unit $unit"
  echo "build $build"
  echo "size $size"
  echo "parameters ${parameters:--}"
} > "$record"

step_start=0
begin_step() {
  step_start=$(date +%s)
  echo "pnr: $unit: $1"
}
end_step() {
  local step=$1 status=$2
  echo "$step $status $(($(date +%s) - step_start))" >> "$record"
  echo "pnr: $unit: $step exit $status after $(($(date +%s) - step_start)) s"
}

# Synthesize with the reference and stages for the check
begin_step "synthesis${parameters:+ with $parameters}"
status=0
SYNTH_PARAMETERS=$parameters SYNTH_THREADS=$cores \
  EQUIV_STAGES=$build_dir/check/in/stages EQUIV_REFERENCE=$build_dir/check/in/ref.v \
  "$tools_dir/synth.sh" "$filelist" "$unit" "$build_dir/synth" || status=$?
end_step synth $status
[ "$status" -eq 0 ] || exit 1

# Place and route
nickname=bsr_${build}_${unit#bsr_}
[ "$size" = full ] || nickname=${nickname}_$size
results=$build_dir/flow/results/asap7/$nickname/base
mkdir -p "$results"
cp "$build_dir/synth/$unit.v" "$results/1_2_yosys.v"
cp "$root/syn/bsr.sdc" "$results/1_2_yosys.sdc"
size_setting=""
[ "$size" = full ] || size_setting=$size

# Bound the skew of the clock tree. laypnr's tree builder otherwise spends
# up to a few hundred ps of skew on setup, which leaves thousands of short
# paths to be padded for hold, and the padding costs setup again.
cts_args="-sink_clustering_enable -repair_clock_nets -max_skew ${PNR_MAX_SKEW:-50}"
begin_step "layout into $build_dir/flow"
status=0
(
  cd "$build_dir/flow"
  make -f "$FLOW_HOME/Makefile" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
    DESIGN_CONFIG="$root/syn/config.mk" \
    BSR_BUILD="$build" BSR_UNIT="$unit" BSR_SIZE="$size_setting" \
    OPENROAD_EXE="$(command -v laypnr)" \
    CTS_ARGS="$cts_args" \
    SYNTH_NETLIST_FILES="$results/1_2_yosys.v" \
    NUM_CORES="$cores" \
    WORK_HOME="$build_dir/flow" \
    finish < /dev/null > "$build_dir/flow.log" 2>&1
) || status=$?
end_step layout $status

# Drop the databases of the stages before routing, a few GB per unit
find "$build_dir/flow/results" -name '[1-4]_*.odb' -delete
if [ "$status" -ne 0 ]; then
  grep -E '^\[ERROR|^Error|Error:' "$build_dir/flow.log" | head -n 5 >&2 || true
  tail -n 5 "$build_dir/flow.log" >&2
  echo "pnr: FAIL $unit: layout (log $build_dir/flow.log)" >&2
  exit 1
fi

# Prove the routed netlist equal to the RTL
begin_step "equivalence of $results/6_final.v"
status=0
"$tools_dir/equiv_netlist.sh" "$build_dir/check" "$unit" "$results/6_final.v" "$build_dir/synth/libs.txt" \
  > "$build_dir/equiv.log" 2>&1 || status=$?
cat "$build_dir/equiv.log"
end_step equiv $status
[ "$status" -eq 0 ] || exit 1
echo "pnr: PASS $unit"
