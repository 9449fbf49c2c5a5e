#!/usr/bin/env bash
# Place and route one build with laypnr under the stock flow
#
# Usage: tools/pnr.sh NETLIST BUILD_DIR
#
# Runs the OpenROAD flow scripts with syn/config.mk on a netlist from
# tools/synth.sh. Not part of CI.
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 NETLIST BUILD_DIR" >&2
  exit 2
fi

netlist=$(realpath "$1")
build_dir=$2
root=$(pwd)

command -v laypnr > /dev/null || {
  echo "pnr: laypnr is not on PATH" >&2
  exit 1
}

mkdir -p "$build_dir"
cd "$build_dir"
make -f "${FLOW_HOME:?FLOW_HOME must point at the flow scripts}/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  OPENROAD_EXE="$(command -v laypnr)" \
  SYNTH_NETLIST_FILES="$netlist" \
  NUM_CORES="$(nproc)" \
  WORK_HOME="$(pwd)"
