#!/usr/bin/env bash
set -u

out=$(realpath -m "${1:-build/gates}")
shift
stages=${*:-synth smoke reset}
root=$(realpath "$(dirname "$0")/..")
build=${GATES_BUILD:-small}
threads=${THREADS:-2}
seed=${GATES_SEED:-1}
reset_cycles=${GATES_RESET_CYCLES:-1 4}
idle_cycles=${GATES_IDLE_CYCLES:-300}
limit=${GATES_TIMEOUT:-1800}
netlist=$out/synth/lbo_top.v
start=$(date +%s)
mkdir -p "$out"
rm -f "$out/results.txt"

has() { [[ " $stages " == *" $1 "* ]]; }
result() { echo "$*" | tee -a "$out/results.txt"; }

# CELL MODELS
# The platform's RVT models with their specify blocks off, and empty models for
# the physical-only cells. They are read where they lie.
cells=()
cell_dir=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
for model in "$cell_dir"/asap7sc7p5t_*_RVT_*.v "$cell_dir"/empty.v; do
  [[ -f $model ]] && cells+=(-v "$model")
done

# Packages of the build come first, then the netlist and the macro models.
design=(-nospecify "${cells[@]}"
  "$root/rtl/cfg/$build/lbo_cfg_pkg.sv" "$root/rtl/lbo_pkg.sv" "$netlist"
  -F "$root/rtl/lbo_sim_models.f")

simulate() {
  local log=$1
  shift
  timeout "$limit" poppy sim --threads 1 --build-threads "$threads" "${design[@]}" "$@" \
    > "$log" 2>&1
}

# SYNTHESIS
if has synth; then
  rm -rf "$out/synth"
  if THREADS=$threads timeout "$limit" gatesyn "$root/tools/synth.tcl" "$build" lbo_top \
      "$out/synth" > "$out/synth.log" 2>&1 && [[ -s $netlist ]]; then
    result "PASS synthesis $build: $(awk '/^cells/ {c = $2} /^registers/ {r = $2}
      END {print c " cells, " r " registers"}' "$out/synth/results.rpt")"
  else
    result "FAIL synthesis $build (see $out/synth.log)"
  fi
fi

# The simulations need the netlist and the cell models.
ready=1
if [[ ! -s $netlist ]]; then
  ready=0
  why="no netlist $netlist"
elif [[ ${#cells[@]} -lt 12 ]]; then
  ready=0
  why="cell models missing in $cell_dir"
fi

# SMOKE TEST ON THE NETLIST
if has smoke; then
  log=$out/smoke.log
  if [[ $ready -eq 0 ]]; then
    result "FAIL smoke ($why)"
  elif simulate "$log" -I "$root/dv/model" -F "$root/dv/gates/lbo_gates_tb.f" \
      "$root/dv/model/lbo_model.c" --top lbo_tb --seed "$seed" +TEST=smoke \
      +CASES="$root/dv/tests/cases/$build" +ROOT="$root" &&
      grep -q '^TEST smoke PASS' "$log"; then
    result "PASS smoke $build seed $seed, from X"
  else
    result "FAIL smoke $build seed $seed ($(grep -m1 -E '^TEST|ERROR|FATAL' "$log" || echo "no verdict"), see $log)"
  fi
fi

# RESET FROM X
# Each reset length gets its own run, and every check line of a run must be present.
if has reset; then
  for cycles in $reset_cycles; do
    log=$out/reset_$cycles.log
    length="$cycles reset cycle"
    [[ $cycles -ne 1 ]] && length+=s
    if [[ $ready -eq 0 ]]; then
      result "FAIL reset, $length ($why)"
      continue
    fi
    simulate "$log" -F "$root/dv/gates/lbo_gates_reset_tb.f" --top lbo_gates_reset_tb \
      +RESET_CYCLES="$cycles" +IDLE_CYCLES="$idle_cycles"
    for check in reset_low first_known idle_known; do
      line=$(grep -m1 "^CHECK $check " "$log")
      if [[ -z $line ]]; then
        result "FAIL $check, $length (not run, see $log)"
      else
        read -r _ _ verdict detail <<< "$line"
        result "$verdict $check, $length $detail"
      fi
    done
  done
fi

# SUMMARY
passed=$(grep -c '^PASS' "$out/results.txt")
failed=$(grep -c '^FAIL' "$out/results.txt")
echo "$passed passed, $failed failed, wall time $(( $(date +%s) - start )) s"
[[ $failed -eq 0 && $passed -gt 0 ]]
