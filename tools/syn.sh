#!/usr/bin/env bash
# Slow-corner synthesis
#
# Usage: tools/syn.sh TOP CONSTRAINTS OUT_DIR SOURCE... [NAME=VALUE ...]
# Settings come from the SYN_* variables of tools.mk.
set -euo pipefail

top=$1
sdc=$2
out=$3
shift 3
sources=()
params=()
for word in "$@"; do
  if [[ $word == *=* ]]; then
    params+=("$word")
  else
    sources+=("$word")
  fi
done

platform=${SYN_PLATFORM:?set SYN_PLATFORM to the ASAP7 platform folder}
vt=${SYN_VT:-RVT}
threads=${SYN_THREADS:-$(nproc)}
timeout=${SYN_TIMEOUT:-2400}
paths=${SYN_PATHS:-1}
memory_gb=${SYN_MEMORY_GB:-$(awk '/^MemTotal/ {print int($2 * 0.75 / 1048576)}' /proc/meminfo)}
here=$(cd "$(dirname "$0")" && pwd)

fail() {
  echo "synth: FAIL $top: $*"
  exit 1
}

for file in "$sdc" "${sources[@]}"; do
  [[ -f $file ]] || fail "missing $file"
done
[[ -f $platform/config.mk ]] || fail "no platform at $platform"

# Ask the platform for its slow-corner cells, barred cells and LEF
platform_vars=$(make -s --no-print-directory -f - show \
  PLATFORM_DIR="$platform" ASAP7_USE_VT="$vt" <<'EOF'
include $(PLATFORM_DIR)/config.mk
show:
	@echo "$(WC_NLDM_LIB_FILES)"
	@echo "$(DONT_USE_CELLS)"
	@echo "$(TECH_LEF) $(SC_LEF) $(ADDITIONAL_LEFS)"
	@echo "$(LIB_DIR)"
EOF
)
{
  read -r cell_libs
  read -r dont_use
  read -r cell_lefs
  read -r lib_dir
} <<< "$platform_vars"

# Add every memory macro of the platform, after the cells so that the
# cells' picosecond unit holds
shopt -s nullglob
macro_libs=("$lib_dir"/fakeram*.lib "$lib_dir"/fakeregfile*.lib)
macro_lefs=("$platform"/lef/fakeram*.lef "$platform"/lef/fakeregfile*.lef)
shopt -u nullglob
[[ ${#macro_libs[@]} -gt 0 ]] || fail "no memory macros in $lib_dir"

rm -rf "$out"
mkdir -p "$out"
log=$out/synth.log
echo "synth: $top (${sources[*]}) ${params[*]:-}"
echo "synth: $vt cells at the slow corner, ${#macro_libs[@]} macros, $threads threads, $memory_gb GB"

# Cap the address space, so that a design too large for the machine stops
# with a message of its own
status=0
(ulimit -v $((memory_gb * 1048576)) && SYN_TOP=$top SYN_OUT=$out SYN_SDC=$sdc SYN_THREADS=$threads \
  SYN_SOURCES="${sources[*]}" SYN_PARAMS="${params[*]:-}" \
  SYN_LIBS="$cell_libs ${macro_libs[*]}" SYN_LEFS="$cell_lefs ${macro_lefs[*]}" \
  SYN_DONT_USE="$dont_use" SYN_KEEP="${SYN_KEEP:-}" SYN_PATHS=$paths \
  timeout "$timeout" gatesyn --run-record "$out/run.json" "$here/syn.tcl" \
  > "$log" 2>&1) || status=$?
grep -E '^(ERROR|Note: \[FLOW-04[0-6]\])' "$log" || true
if [[ $status -eq 124 ]]; then
  fail "stopped after $timeout s (log $log)"
elif [[ $status -ne 0 ]]; then
  tail -20 "$log"
  fail "exit $status (log $log)"
fi

# Check that every report is there and has its figures
reports=(results area cells memories estimate)
if [[ $paths -eq 2 ]]; then
  reports+=(paths endpoints)
elif [[ $paths -ne 0 ]]; then
  reports+=(paths endpoints units unit_ends unit_paths register_ends drv)
fi
for report in "${reports[@]}"; do
  [[ -s $out/$report.rpt ]] || fail "missing report $report.rpt"
done
[[ -s $out/$top.v ]] || fail "missing netlist $top.v"
for key in cells registers area 'worst slack' 'total negative slack'; do
  grep -q "^$key " "$out/results.rpt" || fail "no '$key' in results.rpt"
done
grep -q 'FLOW-040' "$log" || fail "no layout estimate in the log"

# Summarize
{
  grep -E '^(cells|registers|area|worst slack|total negative slack) ' "$out/results.rpt"
  awk '/ +fake(ram|regfile)/ {count += $1} END {print "macros " count + 0}' "$out/cells.rpt"
  sed -n 's/.*\[FLOW-040\] /estimate /p' "$log"
  [[ $paths -ne 0 ]] || echo "path reports not run"
} > "$out/summary.txt"
cat "$out/summary.txt"
echo "synth: PASS $top (reports in $out)"
