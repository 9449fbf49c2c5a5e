#!/usr/bin/env bash
# Build and run one test under Verilator
#
# Usage: tools/verilate.sh FILELIST TOP SEED BUILD_DIR [--random-init=MODULE] [ARGS...]
#
# Takes the same arguments as tools/sim.sh. Every register starts from a
# random value drawn from SEED, so --random-init is accepted and needs no
# module. Arguments that start with + are passed to the run, the rest to the
# build. COVERAGE=1 adds line and branch coverage, written to
# BUILD_DIR/coverage.dat. VERILATE_OBJ_DIR names the build folder (BUILD_DIR/obj
# by default), and VERILATE_REUSE=1 runs the model already built there and
# fails when there is none. VERILATE_BUILD_ONLY=1 builds without running, and
# VERILATE_MEMORY caps the address space of the build, in bytes.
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

build_args=()
run_args=()
for arg in "$@"; do
  case $arg in
    --random-init=*) ;;
    +define+* | +incdir+*) build_args+=("$arg") ;;
    +*) run_args+=("$arg") ;;
    *) build_args+=("$arg") ;;
  esac
done

mkdir -p "$build_dir"
log=$build_dir/verilator.log
obj_dir=${VERILATE_OBJ_DIR:-$build_dir/obj}
mkdir -p "$obj_dir"

# Build coverage models without C++ optimization. Their runs are short, and
# -O0 cut the build of tb_qpc from 317 s to 125 s.
if [ "${COVERAGE:-0}" = 1 ]; then
  build_args+=(--coverage-line --coverage-user -CFLAGS -O0)
  rm -f "$build_dir/coverage.dat"
  run_args+=("+verilator+coverage+file+$build_dir/coverage.dat")
fi

# Cap the address space of the build when VERILATE_MEMORY gives a size in
# bytes. A build of a top-level bench that needs more stops with an error
# instead of pushing the other jobs of a shared machine out of memory.
limit=()
if [ -n "${VERILATE_MEMORY:-}" ]; then
  limit=(prlimit --as="$VERILATE_MEMORY")
fi

# build, unless another run built this model in the same folder; a missing
# model then means that build failed, and building it again here would race
# with the other runs of the group
if [ "${VERILATE_REUSE:-0}" = 1 ]; then
  if [ ! -x "$obj_dir/V$top" ]; then
    echo "verilate: FAIL $top: no model in $obj_dir, whose build failed" | tee "$log" >&2
    exit 1
  fi
  echo "verilate: reusing $obj_dir/V$top" > "$log"
else
  echo "verilate: building $top" > "$log"
  # Give files without a timescale 1ns/1ps. Verilator takes 1ps for them, so
  # a bench with an #1 clock ran delays written in nanoseconds elsewhere a
  # thousand times too long against its clock.
  if ! "${limit[@]}" verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ns/1ps --x-initial unique --x-assign unique -j "${VERILATE_JOBS:-0}" \
    -f "$filelist" --top-module "$top" -Mdir "$obj_dir" -o "V$top" \
    "${build_args[@]}" >> "$log" 2>&1 < /dev/null; then
    echo "verilate: FAIL $top: build failed (log $log)" >&2
    exit 1
  fi
  if [ "${VERILATE_BUILD_ONLY:-0}" = 1 ]; then
    echo "verilate: built $top in $obj_dir"
    exit 0
  fi
fi

# run
set +e
"$obj_dir/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 "${run_args[@]}" \
  >> "$log" 2>&1 < /dev/null
status=$?
set -e

error_line=$(grep -m1 -E '^%(Error|Fatal)|^\[[0-9]+\] %Error|^(ERROR|FATAL)\b' "$log" || true)

# Take the verdict from the last line before the $finish notice. Verilator
# runs the rest of the calling process after $finish until it waits, so a
# bench that calls $finish in the middle of an initial block prints more.
last_line=$(awk '/^- .*: Verilog \$finish/ { exit } { print }' "$log" \
  | grep -v '^[[:space:]]*$' | grep -v '^- ' | tail -n 1 || true)

if [ "$status" -ne 0 ] || [ -n "$error_line" ] || [ "$last_line" != "TEST PASSED" ]; then
  reason=${error_line:-$last_line}
  echo "verilate: FAIL $top seed $seed: $reason (log $log)" >&2
  exit 1
fi

echo "verilate: PASS $top seed $seed (log $log)"
