#!/usr/bin/env bash
# Prove a netlist equal to its reference
set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 CHECK_DIR TOP NETLIST LIBS_FILE" >&2
  exit 2
fi

check_dir=$1
top=$2
netlist=$3
libs_file=$4
wall=${EQUIV_WALL:-1800}

command -v eqcheck > /dev/null || {
  echo "equiv: eqcheck is not on PATH" >&2
  exit 1
}

# Resolve links because eqcheck refuses them
check_dir=$(cd "$check_dir" && pwd -P)
for file in "$check_dir/in/ref.v" "$check_dir/in/ref.v.boxes" "$netlist" "$libs_file"; do
  [ -s "$file" ] || {
    echo "equiv: FAIL $top: $file is missing or empty" >&2
    exit 1
  }
done

# Copy the netlist one folder below the check
rm -rf "$check_dir/in/net"
mkdir -p "$check_dir/in/net"
cp "$netlist" "$check_dir/in/net/$top.v"

# Write the job
libs=""
while read -r lib; do
  [ -n "$lib" ] && libs="$libs'$lib', "
done < "$libs_file"
hints=""
[ -d "$check_dir/in/stages" ] && hints="hints: ['in/stages']"
clock=""
grep -qE '^\s*input\s+clk\s*;' "$netlist" && clock="clock: ['clk']"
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
$clock
$hints
report_json: 'report.json'
log_file: 'check.log'
budget_wall_s: $wall
threads: ${EQUIV_THREADS:-1}
JOB

# Run the check
echo "equiv: checking $top"
status=0
(cd "$check_dir" && eqcheck --config job.yaml < /dev/null > run.log 2>&1) || status=$?
tail -n 5 "$check_dir/run.log"
if [ "$status" -ne 0 ]; then
  echo "equiv: FAIL $top (eqcheck exit $status, log $check_dir/run.log)" >&2
  exit 1
fi
echo "equiv: PASS $top"
