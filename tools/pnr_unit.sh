#!/usr/bin/env bash
set -u

unit=$1
out=$(realpath -m "$2")
shift 2
stages=${*:-synth layout check equiv}
root=$(realpath "$(dirname "$0")/..")
threads=${THREADS:-3}
router=${PNR_EXE:-/usr/local/bin/laypnr}
macros=${MACROS:?MACROS must list the RAM macros of syn/config.mk}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
orfs=$out/orfs
results=$orfs/results/asap7/$unit/base
mkdir -p "$out"

has() { [[ " $stages " == *" $1 "* ]]; }
timed() { echo "$1 $((SECONDS - $2))" > "$out/$1.time"; }

# SYNTHESIS OF THE LAYOUT BUILD
if has synth; then
  rm -rf "$out/synth" "$orfs" "$out/equiv" "$out"/*.rc "$out"/*.time "$out/check.txt" "$out/summary.txt"
  start=$SECONDS
  if ! THREADS=$threads gatesyn "$root/tools/synth.tcl" layout "$unit" "$out/synth" ref \
      > "$out/synth.log" 2>&1; then
    echo "synthesis: FAIL (see $out/synth.log)" | tee "$out/summary.txt"
    exit 1
  fi
  timed synthesis $start
fi

# PLACE AND ROUTE
if has layout; then
  rm -rf "$orfs" "$out/equiv" "$out/layout.rc" "$out/layout.time" "$out/equivalence.time" "$out/check.txt"
  start=$SECONDS
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$unit" WORK_HOME="$orfs" NUM_CORES="$threads" \
    OPENROAD_EXE="$router" SYNTH_NETLIST_FILES="$out/synth/$unit.v" \
    finish > "$out/layout.log" 2>&1
  echo $? > "$out/layout.rc"
  timed layout $start
fi

# ROUTING, DRC AND SLACK
if has check; then
  bash "$root/tools/pnr_check.sh" "$unit" "$out" > "$out/check.txt"
fi

# EQUIVALENCE OF THE ROUTED NETLIST AND THE RTL
# The checker refuses inputs in its working folder, so they go one level down.
if has equiv; then
  eq=$out/equiv
  rm -rf "$eq" "$out/equivalence.time"
  start=$SECONDS
  mkdir -p "$eq/in"
  cp "$out/synth/ref.v" "$out/synth/ref.v.boxes" "$eq/in/"
  cp -r "$out/synth/stages" "$eq/in/stages"
  if [[ -f $results/6_final.v ]]; then
    cp "$results/6_final.v" "$eq/in/net.v"
  fi
  libs=""
  for cells in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
      OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
    libs+="'$lib_dir/asap7sc7p5t_$cells', "
  done
  for macro in $macros; do
    libs+="'$lib_dir/$macro.lib', "
  done
  dont_care=""
  if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out/synth/ref.found"; then
    dont_care="golden_x: dont_care"
  fi
  cat > "$eq/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${libs%, }]
mode: replace
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: ${EQUIV_WALL_S:-1200}
report_json: 'report.json'
log_file: 'equiv.log'
${dont_care:-golden_x: free}
EOF
  (cd "$eq" && eqcheck --config job.yaml > run.txt 2>&1; echo $? > rc)
  timed equivalence $start
fi

# SUMMARY
{
  cat "$out/check.txt" 2>/dev/null || echo "layout checks: FAIL (not run)"
  if [[ -f $out/equiv/rc ]]; then
    rc=$(cat "$out/equiv/rc")
    case $rc in
      0) echo "equivalence: PASS" ;;
      1) echo "equivalence: FAIL (not equivalent)" ;;
      2) echo "equivalence: FAIL (no answer)" ;;
      *) echo "equivalence: FAIL (exit $rc)" ;;
    esac
  else
    echo "equivalence: FAIL (not run)"
  fi
  times=$(cat "$out"/synthesis.time "$out"/layout.time "$out"/equivalence.time 2>/dev/null |
    awk '{printf "%s%s %d s", sep, $1, $2; sep = ", "}')
  echo "run time: ${times:-none recorded}, $threads threads"
} > "$out/summary.txt"

if grep -q FAIL "$out/summary.txt"; then
  echo "$unit: FAIL"
  cat "$out/summary.txt"
  exit 1
fi
echo "$unit: PASS"
cat "$out/summary.txt"
