#!/usr/bin/env bash
# Testbench run
#
# Usage: run_tb.sh SIMULATOR NAME BUILD_DIR TIMEOUT BUILD_COMMAND RUN_COMMAND [BUILD_TIMEOUT]
# Writes BUILD_DIR/result as "PASS seconds" or "FAIL reason" and always exits 0,
# so the caller can count every run. The build and the run are timed out
# separately, so a slow build or a wait for a shared build never cuts a run short.
set -uo pipefail

kind=$1
name=$2
dir=$3
limit=$4
build_cmd=$5
run_cmd=$6
build_limit=${7:-$4}

mkdir -p "$dir"
rm -f "$dir/result" "$dir/build.log" "$dir/run.log"
start=$(date +%s.%N)
run_start=$start
echo "  start $kind/$name"

seconds_since() {
  awk -v a="$1" -v b="$(date +%s.%N)" 'BEGIN { printf "%.1f", b - a }'
}

finish() {
  local verdict=$1
  local log=${2:-}
  local elapsed
  local times
  elapsed=$(seconds_since "$start")
  times="${elapsed} s"
  if [[ -n $build_cmd && $run_start != "$start" ]]; then
    times="${elapsed} s, run $(seconds_since "$run_start") s"
  fi
  if [[ $verdict == PASS ]]; then
    echo "PASS $elapsed" > "$dir/result"
    echo "  PASS  $kind/$name ($times)"
  else
    echo "FAIL $verdict" > "$dir/result"
    echo "  FAIL  $kind/$name: $verdict ($times, log $log)"
    tail -n 20 "$log" | sed "s|^|    $kind/$name: |"
  fi
  exit 0
}

# Build
if [[ -n $build_cmd ]]; then
  echo "$build_cmd" > "$dir/build.cmd"
  timeout "$build_limit" bash -c "$build_cmd" > "$dir/build.log" 2>&1
  status=$?
  if [[ $status -eq 124 ]]; then
    finish "build timed out after $build_limit s" "$dir/build.log"
  elif [[ $status -ne 0 ]]; then
    finish "build exit $status" "$dir/build.log"
  fi
fi

# Run
run_start=$(date +%s.%N)
echo "$run_cmd" > "$dir/run.cmd"
timeout "$limit" bash -c "$run_cmd" > "$dir/run.log" 2>&1
status=$?
if [[ $status -eq 124 ]]; then
  finish "timed out after $limit s" "$dir/run.log"
elif [[ $status -ne 0 ]]; then
  finish "exit $status" "$dir/run.log"
elif grep -q '^RESULT: FAIL' "$dir/run.log"; then
  finish "RESULT: FAIL" "$dir/run.log"
elif ! grep -qx 'RESULT: PASS' "$dir/run.log"; then
  finish "no RESULT: PASS line" "$dir/run.log"
fi
finish PASS
