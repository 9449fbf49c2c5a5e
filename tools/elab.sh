#!/usr/bin/env bash
# Elaborate one build with the synthesis linter
#
# Usage: tools/elab.sh FILELIST TOP [MODEL_LIST]
#
# MODEL_LIST names the macro models, one "-v FILE" a line. They are read as
# trusted sources, so only the design itself is judged. The run fails on any
# latch, combinational loop, undriven or multiply driven net.
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 FILELIST TOP [MODEL_LIST]" >&2
  exit 2
fi

filelist=$1
top=$2
model_list=${3:-}

if ! command -v gatesyn > /dev/null; then
  echo "elab: gatesyn is not on PATH" >&2
  exit 1
fi
if [ ! -f "$filelist" ]; then
  echo "elab: file list $filelist not found" >&2
  exit 1
fi

cmd=(gatesyn lint --top "$top" --rules chip --no-latches)
if [ -n "$model_list" ]; then
  while read -r flag path; do
    if [ "$flag" = "-v" ] && [ -n "$path" ]; then
      cmd+=(--ours "$path")
    fi
  done < "$model_list"
fi
cmd+=(-f "$filelist")

echo "elab: $top from $filelist"
if ! "${cmd[@]}" < /dev/null; then
  echo "elab: FAIL $top" >&2
  exit 1
fi
echo "elab: PASS $top"
