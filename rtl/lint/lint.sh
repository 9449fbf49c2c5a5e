#!/usr/bin/env bash
# Lint one build with Verilator and slang
#
# Usage: rtl/lint/lint.sh FILELIST TOP FALLBACK
set -euo pipefail

filelist=$1
top=$2
fallback=${3:-0}
models=dv/models/models.f

tops=$(rtl/lint/tops.sh "$filelist" "$top" "$fallback")

for module in $tops; do
  echo "lint: verilator $filelist top $module"
  verilator --lint-only -Wall rtl/lint/verilator.vlt -f "$filelist" -f "$models" \
    --top-module "$module"

  echo "lint: slang $filelist top $module"
  slang -q -Wextra -Werror -f rtl/lint/slang.f -f "$filelist" -f "$models" --top "$module"
done
echo "lint: PASS $filelist"
