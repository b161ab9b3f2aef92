#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL
#
# Usage: tools/eq.sh TOP NETLIST STAGES OUT_DIR SOURCE... [NAME=VALUE ...]
# The platform comes from SYN_PLATFORM and SYN_VT, as for synthesis.
set -euo pipefail

top=$1
netlist=$2
stages=$3
out=$4
shift 4
sources=()
params=()
for item in "$@"; do
  if [[ $item == *.f ]]; then
    sources+=(-f "$item")
  elif [[ $item == *=* ]]; then
    params+=(-G "$item")
  else
    sources+=("$item")
  fi
done

platform=${SYN_PLATFORM:?set SYN_PLATFORM to the ASAP7 platform folder}
vt=${SYN_VT:-RVT}
wall=${EQ_WALL_S:-1800}
# NAME=VALUE of a reset that the job holds first, or empty for any power-up
reset=${EQ_RESET:-}
reset_cycles=${EQ_RESET_CYCLES:-2}
# any: registers that the reset leaves unset may hold any value when it ends
unreset=${EQ_UNRESET:-}
# any: an x of the reference (a read past the end of a memory) may be any value
x_value=${EQ_X:-}
threads=${EQ_THREADS:-}

fail() {
  echo "equivalence: FAIL $top: $*"
  exit 1
}

[[ -s $netlist ]] || fail "missing netlist $netlist"
[[ -d $stages ]] || fail "missing synthesis stages $stages"

# Ask the platform for its slow-corner cells
lib_vars=$(make -s --no-print-directory -f - show \
  PLATFORM_DIR="$platform" ASAP7_USE_VT="$vt" <<'MAKE'
include $(PLATFORM_DIR)/config.mk
show:
	@echo "$(WC_NLDM_LIB_FILES)"
	@echo "$(LIB_DIR)"
MAKE
)
{
  read -r cell_libs
  read -r lib_dir
} <<< "$lib_vars"

# Lay out the job folder with its inputs one level below
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)
libs=()
for lib in $cell_libs; do
  name=$(basename "$lib" .gz)
  if [[ $lib == *.gz ]]; then
    gzip -dc "$lib" > "$out/in/$name"
  else
    cp "$lib" "$out/in/$name"
  fi
  libs+=("in/$name")
done
for macro in $(grep -ohE '^ *fake(ram|regfile)[0-9a-z_]+ ' "$netlist" | sort -u); do
  cp "$lib_dir/$macro.lib" "$out/in/$macro.lib"
  libs+=("in/$macro.lib")
done
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

if [[ -n $reset ]]; then
  echo "equivalence: $top from reset $reset held for $reset_cycles cycles, so the proof holds only after it"
  if [[ $unreset == any ]]; then
    echo "equivalence: $top registers that the reset leaves unset may hold any value when it ends"
  fi
elif [[ -n $unreset ]]; then
  fail "EQ_UNRESET=$unreset needs a reset"
fi
[[ -z $unreset || $unreset == any ]] || fail "EQ_UNRESET=$unreset is not 'any'"
[[ -z $x_value || $x_value == any ]] || fail "EQ_X=$x_value is not 'any'"

# Write the reference from the RTL
echo "equivalence: $top reference ${params[*]:-}"
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$out/$lib")
done
gatesyn ref --top "$top" "${lib_args[@]}" --findings "$out/in/findings.txt" \
  -o "$out/in/ref.v" "${params[@]}" "${sources[@]}" > "$out/ref.log" 2>&1 \
  || { tail -20 "$out/ref.log"; fail "no reference (log $out/ref.log)"; }

# Write the job for one treatment of the reference's x
write_job() {
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    printf "liberty_files: [%s]\n" "$(printf "'%s', " "${libs[@]}" | sed 's/, $//')"
    echo "mode: replace"
    echo "golden_x: $1"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "hints: ['in/stages']"
    echo "budget_wall_s: $wall"
    if [[ -n $reset ]]; then
      echo "reset: {${reset%%=*}: ${reset#*=}}"
      echo "reset_cycles: $reset_cycles"
      if [[ $unreset == any ]]; then
        echo "unset_registers: chosen_after_reset"
      fi
    fi
    if [[ -n $threads ]]; then
      echo "threads: $threads"
    fi
    echo "report_json: eq_$1.json"
  } > "$out/job_$1.yaml"
}

# Prove the netlist whatever the reference's x hold; only a proof passes
prove() {
  golden_x=$1
  write_job "$1"
  echo "equivalence: $top proof with golden_x $1 (log $out/eq_$1.log)"
  status=0
  (cd "$out" && eqcheck --config "job_$1.yaml" > "eq_$1.log" 2>&1) || status=$?
  grep -h 'Verdict' "$out/eq_$1.log" | tail -1 || true
}
# List the reference's register bits that the reset sets and those it leaves unset
if [[ -n $reset ]]; then
  write_job free
  (cd "$out" && eqcheck resets --config job_free.yaml --design 1 > resets.txt 2>&1) \
    || { tail -5 "$out/resets.txt"; fail "no list of the reset's registers"; }
  echo "equivalence: $top reset of the reference: $(head -1 "$out/resets.txt") (list $out/resets.txt)"
fi

# Prove with the reference's x taken as any value only where the block asks for it
if [[ $x_value == any ]]; then
  echo "equivalence: $top an x of the reference may be any value in the netlist"
  prove dont_care
else
  prove free

  # Where the reference holds x, a difference may lie only there
  if [[ $status -eq 1 ]] && grep -qE '^(x|undriven|full_case|parallel_case) ' "$out/in/findings.txt"; then
    echo "equivalence: $top differs where the reference holds x, trying golden_x dont_care"
    prove dont_care
  fi
fi

# Name every setting that narrows the claim on the verdict line
settings=()
[[ -z $reset ]] || settings+=("after $reset held for $reset_cycles cycles")
[[ $unreset != any ]] || settings+=("unset registers free after reset")
[[ $golden_x != dont_care ]] || settings+=("reference x taken as any value")
claim=
if (( ${#settings[@]} )); then
  claim=$(printf '%s, ' "${settings[@]}")
  claim=" (${claim%, })"
fi
case $status in
  0) echo "equivalence: PASS $top$claim" ;;
  1) fail "not equivalent" ;;
  2) fail "no answer" ;;
  *) fail "exit $status" ;;
esac
