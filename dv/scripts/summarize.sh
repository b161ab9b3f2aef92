#!/usr/bin/env bash
# Test summary
#
# Usage: summarize.sh BUILD KNOWN_FAILING RUN...
# A run is SIMULATOR/NAME. A line of KNOWN_FAILING is "NAME reason" or
# "SIMULATOR/NAME reason". Known failures are printed and counted on the line
# before the closing line, which counts the other runs only.
set -euo pipefail

build=$1
known_file=$2
shift 2

declare -A known=()
if [[ -f $known_file ]]; then
  while read -r key reason; do
    [[ -z $key || $key == \#* ]] && continue
    known[$key]=${reason:-no reason given}
  done < "$known_file"
fi

passed=0
failed=0
known_count=0
failures=()
known_failures=()
unexpected_passes=()

for run in "$@"; do
  name=${run#*/}
  result_file=$build/$run/result
  if [[ -f $result_file ]]; then
    verdict=$(cat "$result_file")
  else
    verdict="FAIL no result"
  fi
  reason=${known[$run]:-${known[$name]:-}}
  if [[ $verdict == PASS* ]]; then
    passed=$((passed + 1))
    [[ -n $reason ]] && unexpected_passes+=("$run")
  elif [[ -n $reason ]]; then
    known_count=$((known_count + 1))
    known_failures+=("$run: ${verdict#FAIL } (known: $reason)")
  else
    failed=$((failed + 1))
    failures+=("$run: ${verdict#FAIL }")
  fi
done

echo "test summary:"
for line in "${failures[@]}"; do
  echo "  failed  $line"
done
for line in "${known_failures[@]}"; do
  echo "  known   $line"
done
for run in "${unexpected_passes[@]}"; do
  echo "  passed  $run, listed in $known_file (remove it there)"
done
echo "test: $known_count known failing"
echo "test: $passed passed, $failed failed"

if [[ $failed -gt 0 || $passed -eq 0 ]]; then
  exit 1
fi
