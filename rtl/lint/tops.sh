#!/usr/bin/env bash
# Print the top modules to check in a file list
#
# Usage: rtl/lint/tops.sh FILELIST TOP FALLBACK
#
# Prints TOP when a file of FILELIST declares it. Otherwise, with FALLBACK=1,
# prints every module that nothing instantiates, and with FALLBACK=0 fails.
set -euo pipefail

filelist=$1
top=$2
fallback=${3:-0}

# collect the sources named by the list
sources=$(grep -v -E '^[[:space:]]*(#|//|$|[-+])' "$filelist" || true)
for source in $sources; do
  if [ ! -f "$source" ]; then
    echo "tops: $source of $filelist not found" >&2
    exit 1
  fi
done

if [ -n "$sources" ] && grep -q -E "^[[:space:]]*module[[:space:]]+$top\b" $sources; then
  echo "$top"
  exit 0
fi

if [ "$fallback" != 1 ]; then
  echo "tops: top module $top is not declared in $filelist" >&2
  exit 1
fi

echo "tops: $top is not declared yet, checking every top-level module of $filelist" >&2
listing=$(slang -f "$filelist" -f dv/models/models.f 2>&1) || {
  echo "$listing" >&2
  exit 1
}
found=$(echo "$listing" | awk '/^Top level design units:/ {on = 1; next} on && NF == 0 {on = 0} on {print $1}')
if [ -z "$found" ]; then
  echo "tops: no top-level module found in $filelist" >&2
  exit 1
fi
echo "$found"
