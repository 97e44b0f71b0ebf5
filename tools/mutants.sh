#!/usr/bin/env bash
# Runs mutant rows against their tests on mutated copies of rtl/.
# usage: mutants.sh [--all] [--table FILE] [ID ...], by default the rows of dv/mutants/ci_units.txt.
# Copies and logs go to OUT/mutants, with OUT the build folder (default build).
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
ci_units=$root/dv/mutants/ci_units.txt
equivalent=$root/dv/mutants/equivalent.tsv
base=${OUT:-build}
[ "${base#/}" != "$base" ] || base=$root/$base
out=$base/mutants
jobs=${JOBS:-2}
limit=${MUTANT_TIMEOUT:-600}
# An eqy proof shares the cores with the rest of make ci, where M30 ran past
# ten minutes and M33 past forty at a load average of 25, so proofs get a
# limit of their own.
proof_limit=${MUTANT_PROOF_TIMEOUT:-4800}
all=0
ids=()
while [ $# -gt 0 ]; do
  case $1 in
    --all) all=1 ;;
    --table) table=$(cd "$(dirname "$2")" && pwd)/$(basename "$2"); shift ;;
    *) ids+=("$1") ;;
  esac
  shift
done
[ -f "$table" ] || { echo "no table $table"; exit 2; }
mkdir -p "$out"

# JOB SLOTS
# Under make -j each test or proof waits for a slot of make's job server, and
# the script lends its own slot back while it waits, so that parallel targets
# share the cores.
server=$(printf '%s\n' ${MAKEFLAGS:-} | sed -n 's/^--jobserver-auth=fifo://p')
on_slot() {
  [ -n "$server" ] || { "$@"; return; }
  local token status
  IFS= read -r -n 1 -d '' token <"$server"
  "$@"
  status=$?
  printf '%s' "$token" >"$server"
  return $status
}
if [ -n "$server" ]; then
  printf + >"$server"
  trap 'IFS= read -r -n 1 -d "" _ <"$server"' EXIT
fi

# ROW SELECTION
# Prints id, unit, CI flag and test of each chosen row.
select_rows() {
  python3 - "$table" "$ci_units" "$all" "$@" <<'EOF'
import sys
table, ci_path, run_all, wanted = sys.argv[1], sys.argv[2], sys.argv[3] == "1", sys.argv[4:]
ci = set()
try:
    with open(ci_path) as handle:
        ci = {t.split("#")[0].strip() for t in handle} - {""}
except FileNotFoundError:
    pass
with open(table) as handle:
    lines = [t for t in handle.read().split("\n") if t and not t.startswith("#")]
columns = lines[0].split("\t")
for text in lines[1:]:
    row = dict(zip(columns, text.split("\t")))
    in_ci = row["unit"] in ci
    if wanted and row["id"] not in wanted:
        continue
    if not wanted and not run_all and not in_ci:
        continue
    kind, rest = row["test"].split(" ", 1)
    print(row["id"], row["unit"], "ci" if in_ci else "-", kind, rest)
EOF
}

# Copies rtl/ and applies one row, or exits 3 when the old text is not at its line.
apply_row() {
  local id=$1 dest=$2
  rm -rf "$dest"
  mkdir -p "$dest"
  cp -r "$root/rtl" "$dest/rtl"
  python3 - "$table" "$id" "$dest" <<'EOF'
import os, sys
table, wanted, dest = sys.argv[1:4]
with open(table) as handle:
    lines = [t for t in handle.read().split("\n") if t and not t.startswith("#")]
columns = lines[0].split("\t")
for text in lines[1:]:
    row = dict(zip(columns, text.split("\t")))
    if row.get("id") == wanted:
        break
else:
    sys.exit(f"{wanted}: no such row")
path = os.path.join(dest, row["file"])
with open(path) as handle:
    source = handle.read().split("\n")
number = int(row["line"])
if number > len(source) or source[number - 1] != row["old"]:
    moved = [i + 1 for i, t in enumerate(source) if t == row["old"]]
    print(f"old text now at line {moved[0]}" if len(moved) == 1 else "old text not found")
    sys.exit(3)
source[number - 1] = row["new"]
with open(path, "w") as handle:
    handle.write("\n".join(source))
EOF
}

# Runs one test line against an RTL folder and prints PASS, FAIL, BUILD or NONE.
run_test() {
  local kind=$1 build=$2 name=$3 seed=$4 rtl=$5 dir=$6
  mkdir -p "$dir"
  echo "$build $name $seed" >"$dir/list.txt"
  # The test runs on the slot of its caller, so it must not see the job server.
  MAKEFLAGS= RTL_DIR=$rtl TEST_OUT=$dir TEST_TIMEOUT=$limit \
    bash "$root/tools/run_tests.sh" "$kind" "$dir/list.txt" 1 >"$dir/run.txt" 2>&1
  local log=$dir/${kind}_${build}_${name}_${seed}.log
  if grep -q "^PASS $kind" "$dir/run.txt"; then
    echo PASS
  elif [ ! -s "$log" ]; then
    echo NONE
  elif grep -qE '^[^ ]+:[0-9]+: error:' "$log"; then
    echo BUILD
  elif grep -qE "^TEST $name FAIL|^(ERROR|FATAL): " "$log"; then
    echo FAIL
  else
    echo NONE
  fi
}

# Reruns the eqy proof of a row against its mutated copy and prints PASS or FAIL.
prove_row() {
  local id=$1 config=$2
  local dir=$out/$id/eqy
  rm -rf "$dir"
  mkdir -p "$dir"
  ln -s "$root/rtl" "$dir/rtl"
  ln -s "$root/dv" "$dir/dv"
  ln -s "$out/$id" "$dir/mutant"
  if (cd "$dir" && timeout "$proof_limit" eqy -f -j 1 -d work "$root/$config" >eqy.log 2>&1); then
    echo PASS
  else
    echo FAIL
  fi
}

# Prints one result line for a row.
run_row() {
  local id=$1 unit=$2 ci=$3 kind=$4 build=$5 name=$6 seed=$7
  local dest=$out/$id
  local gone
  gone=$(apply_row "$id" "$dest")
  case $? in
    0) ;;
    3) echo "$id $unit $ci line-gone $gone"; return ;;
    *) echo "$id $unit $ci error $gone"; return ;;
  esac
  local log=$dest/test/${kind}_${build}_${name}_${seed}.log
  local verdict detail=""
  verdict=$(run_test "$kind" "$build" "$name" "$seed" "$dest/rtl" "$dest/test")
  case $verdict in
    PASS) verdict=survived ;;
    FAIL)
      verdict=killed
      detail=$(grep -m1 -E "^(ERROR|FATAL): |^TEST $name FAIL" "$log" | cut -c1-120)
      ;;
    BUILD)
      verdict=build-error
      detail=$(grep -m1 -E ': error:' "$log" | sed "s|$dest/||" | cut -c1-120)
      ;;
    *) verdict=no-verdict detail="time-out or crash, see $log" ;;
  esac
  echo "$id $unit $ci $verdict $detail"

  # A survivor recorded as proved reruns its proof at once, on the same slot.
  [ "$verdict" = survived ] && [ -f "$equivalent" ] || return 0
  local config
  config=$(awk -F'\t' -v id="$id" '$1 == id && $2 == "proved" && $4 != "" {print $4}' "$equivalent")
  [ -z "$config" ] || prove_row "$id" "$config" >"$out/$id/proof.txt"
}
export -f apply_row run_test prove_row run_row on_slot
export root table out limit proof_limit equivalent server

mapfile -t rows < <(select_rows "${ids[@]}")
[ ${#rows[@]} -gt 0 ] || { echo "no rows selected"; exit 2; }

# REFERENCE MODEL
# Mutants change only the RTL, so every test loads one model library, built here.
svdpi=$(dirname "$(find "$(verilator --getenv VERILATOR_ROOT)/include" -name svdpi.h | head -n 1)")
if ! on_slot gcc -O2 -shared -fPIC -I"$root/dv/model" -I"$svdpi" -o "$out/lbo_model.so" \
    "$root/dv/model/lbo_model.c" -lm >"$out/model.log" 2>&1; then
  echo "reference model does not build, see $out/model.log"
  exit 1
fi
export MODEL_LIB=$out/lbo_model.so

# BASELINE
# Every test must pass on the unchanged RTL, or no kill means anything.
baseline_test() {
  echo "baseline $*: $(run_test "$1" "$2" "$3" "$4" "$root/rtl" "$out/baseline/$1_$2_$3_$4")"
}
export -f baseline_test

fail=0
printf '%s\n' "${rows[@]}" | awk '{print $4, $5, $6, $7}' | sort -u |
  xargs -P "$jobs" -L 1 bash -c 'on_slot baseline_test "$@"' _ | sort >"$out/baseline.txt"
cat "$out/baseline.txt"
if [ ! -s "$out/baseline.txt" ] || grep -qv ': PASS$' "$out/baseline.txt"; then
  echo "a test fails on the unchanged RTL, mutants not run"
  exit 1
fi

# MUTANTS
# Rows with a recorded proof start first, because a proof takes minutes.
proved=" $(awk -F'\t' '$2 == "proved" {printf "%s ", $1}' "$equivalent" 2>/dev/null)"
for row in "${rows[@]}"; do
  case $proved in *" ${row%% *} "*) echo "$row" ;; esac
done >"$out/order.txt"
for row in "${rows[@]}"; do
  case $proved in *" ${row%% *} "*) ;; *) echo "$row" ;; esac
done >>"$out/order.txt"
xargs -P "$jobs" -L 1 bash -c 'on_slot run_row "$@"' _ <"$out/order.txt" | sort >"$out/summary.txt"

# VERDICTS
waived=0
while read -r id unit ci verdict detail; do
  note=""
  if [ "$verdict" = survived ] && [ -f "$equivalent" ]; then
    kind=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$equivalent")
    accepted=$(awk -F'\t' -v id="$id" '$1 == id {print $2 ": " $3}' "$equivalent")
    if [ "$kind" = proved ]; then
      config=$(awk -F'\t' -v id="$id" '$1 == id {print $4}' "$equivalent")
      if [ -n "$config" ] && [ "$(cat "$out/$id/proof.txt" 2>/dev/null)" = PASS ]; then
        note=" (proved by eqy, $config)"
        verdict=survived-accepted
      else
        note=" (eqy proof $config failed or undecided, see $out/$id/eqy/eqy.log)"
      fi
    elif [ -n "$accepted" ]; then
      note=" ($accepted)"
      case $accepted in waived:*) waived=$((waived + 1)) ;; esac
      verdict=survived-accepted
    fi
  fi
  echo "$id $unit $verdict$note ${detail}"
  if [ "$ci" = ci ] && [ "$verdict" != killed ] && [ "$verdict" != survived-accepted ]; then
    fail=1
  fi
done <"$out/summary.txt"

killed=$(awk '$4 == "killed"' "$out/summary.txt" | wc -l)
survived=$(awk '$4 == "survived"' "$out/summary.txt" | wc -l)
other=$(awk '$4 != "killed" && $4 != "survived"' "$out/summary.txt" | wc -l)
echo "$killed killed, $survived survived, $other without a verdict (build error, line gone or time-out)"
if [ $waived -gt 2 ]; then
  echo "more than two waived survivors"
  fail=1
fi
exit $fail
