#!/usr/bin/env bash
# Synthesis chip-rule lint
#
# Usage: tools/syn_lint.sh [--refused TEXT] FILE_LIST TOP LOG [NAME=VALUE ...]
# The memory macros of rtl/macro_models.f are declared as trusted black boxes.
# With --refused, the design must be refused with TEXT in the report.
set -euo pipefail

refused=
if [[ ${1:-} == --refused ]]; then
  refused=$2
  shift 2
fi

file_list=$1
top=$2
log=$3
shift 3

macro_list=rtl/macro_models.f

# Collect the macro models and their module names
ours=()
blackboxes=()
while read -r path; do
  [[ -z $path || $path == //* || $path == \#* ]] && continue
  ours+=(--ours "$path")
  while read -r name; do
    blackboxes+=(--blackbox "$name")
  done < <(sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$path")
done < "$macro_list"

# Turn parameter overrides into top-level parameters
params=()
for p in "$@"; do
  params+=(-G "$p")
done

mkdir -p "$(dirname "$log")"
echo "syn-lint: $top ${*:-} ($file_list)"
set +e
gatesyn lint --top "$top" --rules chip --no-latches \
  "${ours[@]}" --empty-blackboxes "${blackboxes[@]}" \
  "${params[@]}" -f "$file_list" > "$log" 2>&1
status=$?
set -e
if [[ -n $refused ]]; then
  if [[ $status -eq 0 ]]; then
    echo "syn-lint: FAIL $top ${*:-} was not refused (log $log)"
    exit 1
  elif ! grep -qF "$refused" "$log"; then
    cat "$log"
    echo "syn-lint: FAIL $top ${*:-} was refused without \"$refused\" (log $log)"
    exit 1
  fi
  echo "syn-lint: PASS $top ${*:-} refused as expected"
  exit 0
fi
if [[ $status -ne 0 ]]; then
  cat "$log"
  echo "syn-lint: FAIL $top ${*:-} (exit $status, log $log)"
  exit 1
fi
echo "syn-lint: PASS $top ${*:-}"
