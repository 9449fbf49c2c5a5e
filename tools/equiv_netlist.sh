#!/usr/bin/env bash
# Prove a netlist equal to its reference
set -euo pipefail

if [ $# -lt 4 ] || [ $# -gt 5 ]; then
  echo "usage: $0 CHECK_DIR TOP NETLIST LIBS_FILE [VERDICT_FILE]" >&2
  exit 2
fi

check_dir=$1
top=$2
netlist=$3
libs_file=$4
verdict=${5:-/dev/null}
wall=${EQUIV_WALL:-1800}

# Record a failure until the check gives its own verdict
printf 'fail\tnot checked\n' > "$verdict"

command -v eqcheck > /dev/null || {
  echo "equiv: FAIL $top: eqcheck is not on PATH" >&2
  printf 'fail\teqcheck not on PATH\n' > "$verdict"
  exit 1
}

# Resolve links because eqcheck refuses them
check_dir=$(cd "$check_dir" && pwd -P)
for file in "$check_dir/in/ref.v" "$check_dir/in/ref.v.boxes" "$netlist" "$libs_file"; do
  [ -s "$file" ] || {
    echo "equiv: FAIL $top: $file is missing or empty" >&2
    printf 'fail\t%s missing or empty\n' "$file" > "$verdict"
    exit 1
  }
done

# Copy the netlist one folder below the check, because eqcheck takes no
# inputs from its working folder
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
grep -qE '^\s*input\s+(wire\s+)?clk\s*[;,)]?\s*$' "$netlist" && clock="clock: ['clk']"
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
echo "equiv: checking $top${clock:+ (clock clk)}"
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
    echo "equiv: FAIL $top: undecided after $seconds s (log $check_dir/run.log)" >&2
    exit 1
    ;;
  *)
    printf 'fail\teqcheck exit %s, log %s\n' "$status" "$check_dir/run.log" > "$verdict"
    echo "equiv: FAIL $top (eqcheck exit $status, log $check_dir/run.log)" >&2
    exit 1
    ;;
esac
