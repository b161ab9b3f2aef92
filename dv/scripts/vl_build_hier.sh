#!/usr/bin/env bash
# Hierarchical Verilator build in two steps
#
# Usage: vl_build_hier.sh FOLDER TOP JOBS [VARIABLE=VALUE...] -- VERILATE_COMMAND...
# The command verilates the design and its hierarchical blocks with one job, and make
# then compiles the blocks' libraries and the model with JOBS jobs, passing on the
# variables. Verilator's makefile for the blocks names a block's wrapper and its makefile
# in one rule, so make with several jobs verilates a block twice at once, and the second
# run can rewrite the block's files while the first one's library is compiled.
set -euo pipefail

folder=$1
top=$2
jobs=$3
shift 3
variables=()
while [[ $# -gt 0 && $1 != -- ]]; do
  variables+=("$1")
  shift
done
[[ $# -gt 1 ]] || { echo "build: no verilate command"; exit 1; }
shift

# Keep a calling make's jobs away from both steps
unset MAKEFLAGS MFLAGS MAKELEVEL

# Verilate with one job
echo "build: verilating $top"
"$@"

# Compile the blocks and the model
echo "build: compiling $top with $jobs jobs"
make -C "$folder" -f "V${top}_hier.mk" -j "$jobs" "${variables[@]}" hier_build
