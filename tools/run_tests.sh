#!/usr/bin/env bash
# Runs simulator tests from a list and prints the pass and fail counts.
# usage: run_tests.sh KIND LIST JOBS, KIND is top or unit, LIST holds "build name seed" lines.
# RTL_DIR, TEST_OUT and TEST_TIMEOUT override the RTL folder, the log folder and the time limit, and
# MODEL_LIB names a reference model library (.so) that is already built.
set -u
kind=$1
list=$2
jobs=${3:-2}
root=$(cd "$(dirname "$0")/.." && pwd)
rtl=$(cd "${RTL_DIR:-$root/rtl}" && pwd)
out=${TEST_OUT:-$root/build/test}
limit=${TEST_TIMEOUT:-1800}
known=$root/dv/tests/known_failures.txt
mkdir -p "$out"
out=$(cd "$out" && pwd)

# JOB SLOTS
# Under make -j each test waits for a slot of make's job server, and the script
# lends its own slot back while it waits, so that parallel targets share the cores.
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

# REFERENCE MODEL
# Poppy compiles a C source on its command line again in every run, so the model
# is built once here as a library and each run loads it with -sv_lib. The model
# uses only the svBitVecVal type of svdpi.h, so any copy of the standard header serves.
model=${MODEL_LIB:-}
if [ -z "$model" ]; then
  model=$out/lbo_model_$kind.so
  svdpi=$(dirname "$(find "$(verilator --getenv VERILATOR_ROOT)/include" -name svdpi.h | head -n 1)")
  if ! on_slot gcc -O2 -shared -fPIC -I"$root/dv/model" -I"$svdpi" -o "$model.tmp" "$root/dv/model/lbo_model.c" \
      -lm >"$out/model_$kind.log" 2>&1 || ! mv "$model.tmp" "$model"; then
    echo "FAIL reference model build, see $out/model_$kind.log"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

run_one() {
  local build=$1 name=$2 seed=$3
  local log=$out/${kind}_${build}_${name}_${seed}.log
  local args=(-F "$rtl/lbo_${build}.f" -F "$rtl/lbo_sim_models.f")
  if [ "$kind" = unit ]; then
    args+=(-F "$root/dv/unit/$name/tb.f" --top "tb_lbo_$name")
  else
    args+=(-F "$root/dv/tb/lbo_tb.f" --top lbo_tb --two-state="random:$seed" --two-state-module lbo_top)
  fi
  local verdict=FAIL
  # The simulator keeps its build files in the folder it runs in, so each
  # test runs in a scratch folder of its own, removed afterwards.
  local work=$out/work_${kind}_${build}_${name}_${seed}
  rm -rf "$work" && mkdir -p "$work"
  if (cd "$work" && timeout "$limit" poppy sim --threads 1 --build-threads 1 -I "$root/dv/model" \
      "${args[@]}" -sv_lib "${model%.so}" --seed "$seed" +TEST="$name" \
      +CASES="$root/dv/tests/cases/$build" +ROOT="$root") >"$log" 2>&1 &&
      grep -q "^TEST $name PASS" "$log"; then
    verdict=PASS
  fi
  rm -rf "$work"
  if grep -qs "^$kind $build $name $seed " "$known"; then
    [ $verdict = PASS ] && verdict=XPASS || verdict=XFAIL
  fi
  echo "$verdict $kind $build $name $seed $log"
}
export -f run_one on_slot
export kind rtl out limit root known server model

# Larger builds run longer, and full, layout, small happens to be their
# alphabetical order, so a stable sort starts the longest tests first.
grep -v '^\s*#' "$list" | grep -v '^\s*$' | sort -s -k1,1 |
  xargs -P "$jobs" -L 1 bash -c 'on_slot run_one "$@"' _ | tee "$out/summary_$kind.txt"
passed=$(grep -c '^PASS\|^XPASS' "$out/summary_$kind.txt")
failed=$(grep -c '^FAIL' "$out/summary_$kind.txt")
xfail=$(grep -c '^XFAIL' "$out/summary_$kind.txt")
echo "$xfail known failures, listed in dv/tests/known_failures.txt"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
