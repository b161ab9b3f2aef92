#!/usr/bin/env bash
# Build a testbench model unless it is newer than every source
#
# Usage: build_once.sh MODEL COMMAND...
# A hierarchical Verilator build fails when it runs again over its own output, so a
# stale model is rebuilt from an empty folder. A build that failed is not tried again
# from the same sources, because every run that shares the model would repeat it.
set -euo pipefail

model=$1
shift
folder=$(dirname "$model")
failed=$folder/.failed

newer_than() {
  find rtl dv -newer "$1" \( -name '*.sv' -o -name '*.svh' -o -name '*.v' \
    -o -name '*.f' -o -name '*.vlt' \) -print -quit
}

if [[ -x $model ]]; then
  newer=$(newer_than "$model")
  if [[ -z $newer ]]; then
    echo "build: $model is newer than every source"
    exit 0
  fi
  echo "build: $newer is newer than $model, building again"
elif [[ -f $failed && -z $(newer_than "$failed") ]]; then
  echo "build: the last build of $model from these sources failed (see the log of that run, and delete $failed to try again)"
  exit 1
fi

# Start from an empty folder, keeping the lock that serializes the build and the log
# and command of a unit testbench's run, which shares the folder
find "$folder" -mindepth 1 -maxdepth 1 ! -name .lock ! -name build.log ! -name build.cmd \
  -exec rm -rf {} +
if ! "$@"; then
  touch "$failed"
  exit 1
fi
