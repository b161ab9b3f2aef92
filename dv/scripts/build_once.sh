#!/usr/bin/env bash
# Build a testbench model unless it is newer than every source
#
# Usage: build_once.sh MODEL COMMAND...
# A hierarchical Verilator build fails when it runs again over its own output, so a
# stale model is rebuilt from an empty folder.
set -euo pipefail

model=$1
shift
folder=$(dirname "$model")

if [[ -x $model ]]; then
  newer=$(find rtl dv -newer "$model" \( -name '*.sv' -o -name '*.svh' -o -name '*.v' \
    -o -name '*.f' -o -name '*.vlt' \) -print -quit)
  if [[ -z $newer ]]; then
    echo "build: $model is newer than every source"
    exit 0
  fi
  echo "build: $newer is newer than $model, building again"
fi

# Start from an empty folder, keeping the lock that serializes the build
find "$folder" -mindepth 1 -maxdepth 1 ! -name .lock -exec rm -rf {} +
"$@"
