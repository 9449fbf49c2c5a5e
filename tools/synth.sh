#!/usr/bin/env bash
# Synthesize one build with gatesyn on the ASAP7 slow corner
#
# Usage: tools/synth.sh FILELIST TOP BUILD_DIR
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 FILELIST TOP BUILD_DIR" >&2
  exit 2
fi

filelist=$1
top=$2
build_dir=$3
sdc=${SDC:-syn/bsr.sdc}
lib_dir=${FLOW_HOME:?FLOW_HOME must point at the flow scripts}/platforms/asap7/lib/NLDM

for tool in gatesyn; do
  command -v "$tool" > /dev/null || {
    echo "synth: $tool is not on PATH" >&2
    exit 1
  }
done

mkdir -p "$build_dir"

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

cmd=(gatesyn --top "$top" --same-polarity --threads "$(nproc)" --sdc "$sdc"
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*'
  -o "$build_dir/$top.v")
for lib in "${libs[@]}"; do
  cmd+=(--lib "$lib")
done
cmd+=(-f "$filelist")

echo "synth: $top from $filelist into $build_dir"
if ! "${cmd[@]}" < /dev/null > "$build_dir/synth.log" 2>&1; then
  tail -n 20 "$build_dir/synth.log" >&2
  echo "synth: FAIL $top (log $build_dir/synth.log)" >&2
  exit 1
fi
tail -n 20 "$build_dir/synth.log"
echo "synth: PASS $top (netlist $build_dir/$top.v)"
