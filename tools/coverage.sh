#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL in Verilator.
# usage: coverage.sh [JOBS], with BUILD (default small), OUT (build folder, default build),
# COV_OUT, TEST_TIMEOUT and MIXED_SEEDS (extra seeds of the mixed test, default 80) as overrides.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${1:-2}
build=${BUILD:-small}
base=${OUT:-build}
[ "${base#/}" != "$base" ] || base=$root/$base
out=${COV_OUT:-$base/coverage}
limit=${TEST_TIMEOUT:-600}
mixed_seeds=${MIXED_SEEDS:-80}
waivers=$root/dv/tests/coverage_waivers.txt
known=$root/dv/tests/known_failures.txt
line_target=90
branch_target=90
start=$(date +%s)

rm -rf "$out/data" "$out/logs" "$out/annotated"
mkdir -p "$out/data" "$out/logs"
out=$(cd "$out" && pwd)

# JOB SLOTS
# Every build and run takes a slot of a make job server, and the C++ compile of
# a build is a sub-make that takes further slots from it. Under make -j the
# script uses make's server and lends its own slot back while it waits, so that
# parallel targets share the cores. Otherwise it serves JOBS slots itself.
server=$(printf '%s\n' ${MAKEFLAGS:-} | sed -n 's/^--jobserver-auth=fifo://p')
if [ -n "$server" ]; then
  printf + >"$server"
  trap 'IFS= read -r -n 1 -d "" _ <"$server"' EXIT
else
  slots=$(mktemp -d)
  server=$slots/fifo
  mkfifo "$server"
  exec 9<>"$server"
  trap 'rm -rf "$slots"' EXIT
  printf "%${jobs}s" "" | tr ' ' + >"$server"
  export MAKEFLAGS="-j$jobs --jobserver-auth=fifo:$server"
fi
on_slot() {
  local token status
  IFS= read -r -n 1 -d '' token <"$server"
  "$@"
  status=$?
  printf '%s' "$token" >"$server"
  return $status
}

# Verilator writes the model and its makefile, and make compiles it, so that
# the compile can join the job server. The start-up code (the Slow files) is
# compiled without optimization, because -O1 took about three minutes on the
# largest such file of the top-level testbench and -O0 eight seconds.
vl_flags=(--main --exe --timing --assert --coverage-line --coverage-user
  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique)
cxx_opt=(OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0)

# BUILDS
build_one() {
  local name=$1 top=$2
  shift 2
  local dir=$out/obj_$name
  local log=$out/logs/build_$name.log
  echo "build $name"
  if ! verilator "${vl_flags[@]}" --top-module "$top" -Mdir "$dir" \
      -F "$root/rtl/lbo_$build.f" -F "$root/rtl/lbo_sim_models.f" "$@" \
      -CFLAGS "-I$root/dv/model" "$root/dv/model/lbo_model.c" >"$log" 2>&1 ||
    ! make -C "$dir" -f "V$top.mk" "${cxx_opt[@]}" >>"$log" 2>&1; then
    echo "FAIL build $name, see $log"
    return 1
  fi
}

# RUNS
run_one() {
  local name=$1 test=$2 seed=$3
  local tag=${name}_${test}_${seed}
  local log=$out/logs/run_$tag.log
  local work=$out/work/$5_$tag
  local verdict=FAIL
  # Each run has a folder of its own, because tests of the same seed draw the
  # same names for their scratch files.
  rm -rf "$work"
  mkdir -p "$work"
  if (cd "$work" && timeout "$limit" "$out/obj_$name/V$4" +TEST="$test" \
      +CASES="$root/dv/tests/cases/$build" +ROOT="$root" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 +verilator+coverage+file+"$out/data/$tag.dat") >"$log" 2>&1 &&
      grep -q "^TEST $test PASS" "$log"; then
    verdict=PASS
  fi
  rm -rf "$work"
  if [ $verdict = FAIL ] && grep -qs "^$5 $build $test $seed " "$known"; then
    verdict=XFAIL
  fi
  [ $verdict = PASS ] || rm -f "$out/data/$tag.dat"
  echo "$verdict $5 $build $test $seed $log"
}

tests_of() {
  grep -v '^\s*#' "$1" | awk -v b="$build" 'NF == 3 && $1 == b { print $2, $3 }'
}

status=0
summary=$out/summary.txt
: >"$summary"
units=$(tests_of "$root/dv/tests/unit_tests.txt" | awk '{ print $1 }' | sort -u)

# The top-level testbench takes longest to compile, so it starts first, and
# every testbench builds at the same time. Its slot is taken before the unit
# builds start, because waiting builds take free slots in no fixed order.
IFS= read -r -n 1 -d '' token <"$server"
{
  build_one top lbo_tb -F "$root/dv/tb/lbo_tb.f"
  result=$?
  printf '%s' "$token" >"$server"
  exit $result
} &
pids=($!)
for unit in $units; do
  on_slot build_one "$unit" "tb_lbo_$unit" -F "$root/dv/unit/$unit/tb.f" -CFLAGS "-I$root/dv/model" \
    +incdir+"$root/dv/model" &
  pids+=($!)
done
built=()
for name in top $units; do
  if wait "${pids[0]}"; then
    built+=("$name")
  elif [ "$name" = top ]; then
    echo "FAIL build top" | tee -a "$summary"
    status=1
  else
    echo "FAIL build unit $name" | tee -a "$summary"
    status=1
  fi
  pids=("${pids[@]:1}")
done

# The runs of every built testbench go into one list, in list order, and the
# summary keeps that order. Extra seeds of the mixed test, above the listed
# ones, follow the lists, because one seed lands on a fraction of the mixed
# test's bins.
{
  case " ${built[*]} " in
    *" top "*) tests_of "$root/dv/tests/tests.txt" | awk '{ print "top", $1, $2, "lbo_tb", "top" }' ;;
  esac
  tests_of "$root/dv/tests/unit_tests.txt" | while read -r test seed; do
    case " ${built[*]} " in
      *" $test "*) echo "$test $test $seed tb_lbo_$test unit" ;;
    esac
  done
  case " ${built[*]} " in
    *" top "*)
      first=$(tests_of "$root/dv/tests/tests.txt" | awk '$1 == "mixed" && $2 > m { m = $2 } END { print m + 1 }')
      for ((seed = first; seed < first + mixed_seeds; seed++)); do
        echo "top mixed $seed lbo_tb top"
      done ;;
  esac
} | nl -ba -w1 -s' ' >"$out/runs.txt"
run_numbered() {
  local number=$1
  shift
  echo "$number $(run_one "$@")"
}
export -f run_one run_numbered on_slot
export out limit root build known server
# A mixed run takes several times as long as most directed tests, so the mixed
# runs start first and the queue ends on short runs.
awk '$3 == "mixed"' "$out/runs.txt" >"$out/queue.txt"
awk '$3 != "mixed"' "$out/runs.txt" >>"$out/queue.txt"
xargs -P "$jobs" -L 1 bash -c 'on_slot run_numbered "$@"' _ <"$out/queue.txt" |
  sort -n -k1,1 | cut -d' ' -f2- | tee -a "$summary"

# MERGE
data=("$out"/data/*.dat)
if [ ! -e "${data[0]}" ]; then
  echo "FAIL no coverage data was written"
  exit 1
fi
# One merge of every file runs alone at the end of make ci, so groups of files
# are merged side by side on slots first and their sums merged after.
merge_group() {
  verilator_coverage --write "$out/part/$1.dat" "${@:2}" >"$out/logs/merge_$1.log" 2>&1
}
export -f merge_group
rm -rf "$out/part"
mkdir -p "$out/part"
printf '%s\n' "${data[@]}" | xargs -L 40 | nl -ba -w1 -s' ' |
  xargs -P "$jobs" -L 1 bash -c 'on_slot merge_group "$@" || echo "group $1"' _ >"$out/logs/merge.log"
if [ -s "$out/logs/merge.log" ] ||
  ! verilator_coverage --write "$out/merged.dat" "$out"/part/*.dat >>"$out/logs/merge.log" 2>&1; then
  echo "FAIL merge, see $out/logs/merge*.log"
  exit 1
fi
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  >"$out/logs/annotate.log" 2>&1

# REPORT
python3 - "$out/merged.dat" "$root" "$waivers" "$line_target" "$branch_target" \
  >"$out/report.txt" <<'EOF'
import collections
import os
import re
import sys

merged, root, waiver_path, line_target, branch_target = sys.argv[1:]
rtl = os.path.join(root, "rtl") + os.sep
failures = []


def line_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


# Waivers: path | first[-last] or * | text on the first line | reason. A waiver
# of a cover point names the cover file, the word point and the point's name.
waivers = []
point_waivers = {}
for number, raw in enumerate(open(waiver_path), 1):
    text = raw.strip()
    if not text or text.startswith("#"):
        continue
    fields = [f.strip() for f in text.split("|")]
    if len(fields) != 4 or not all(fields):
        failures.append(f"waiver line {number} is not path | lines | text | reason")
        continue
    path, span, anchor, reason = fields
    if span == "point":
        point_waivers[(os.path.basename(path), anchor)] = number
        continue
    source = os.path.join(root, path)
    if not os.path.isfile(source):
        failures.append(f"waiver line {number}: no file {path}")
        continue
    if span == "*":
        lines = None
    else:
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
        if not match:
            failures.append(f"waiver line {number}: bad line range {span}")
            continue
        first = int(match.group(1))
        lines = set(range(first, int(match.group(2) or first) + 1))
        source_lines = open(source).read().split("\n")
        if first > len(source_lines) or anchor not in source_lines[first - 1]:
            failures.append(f"waiver line {number}: {path}:{first} no longer holds '{anchor}'")
            continue
    waivers.append({"path": path, "lines": lines, "number": number, "used": 0})

# Points: a line is hit when any point that spans it counted, and every arm of
# an if, a ternary or a case item is one branch.
hits = collections.defaultdict(lambda: collections.defaultdict(int))
arms = collections.defaultdict(lambda: collections.defaultdict(int))
cover_files = ("lbo_tb_cover.sv", "lbo_tb_cover_mixed.sv")
cover = {name: collections.defaultdict(int) for name in cover_files}
for raw in open(merged, errors="replace"):
    if not raw.startswith("C '"):
        continue
    body, count = raw.rstrip("\n").rsplit("' ", 1)
    fields = dict(f.partition("\x02")[::2] for f in body[3:].split("\x01")[1:])
    page = fields.get("page", "").split("/")[0]
    path = fields.get("f", "")
    if page in ("v_covergroup", "v_user"):
        if os.path.basename(path) in cover:
            cover[os.path.basename(path)][fields.get("h", "?")] += int(count)
        continue
    if not path.startswith(rtl) or page not in ("v_line", "v_branch"):
        continue
    rel = os.path.relpath(path, root)
    spanned = line_set(fields.get("S", "")) or {int(fields["l"])}
    for line in spanned:
        hits[rel][line] += int(count)
    if page == "v_branch" or fields.get("o") == "case":
        arms[rel][(int(fields["l"]), fields.get("n"), fields.get("o"))] += int(count)


def waived(path, line):
    for w in waivers:
        if w["path"] == path and (w["lines"] is None or line in w["lines"]):
            w["used"] += 1
            return True
    return False


rows = []
totals = [0, 0, 0, 0, 0, 0]
for path in sorted(set(hits) | set(arms)):
    line_points = {l: c for l, c in hits[path].items() if not waived(path, l)}
    arm_points = {k: c for k, c in arms[path].items() if not waived(path, k[0])}
    excluded = len(hits[path]) - len(line_points) + len(arms[path]) - len(arm_points)
    row = [len(line_points), sum(1 for c in line_points.values() if c),
           len(arm_points), sum(1 for c in arm_points.values() if c), excluded]
    totals = [a + b for a, b in zip(totals, row + [0])]
    rows.append((path, row, sorted(l for l, c in line_points.items() if not c),
                 sorted(k[0] for k, c in arm_points.items() if not c)))

for w in waivers:
    if not w["used"]:
        failures.append(f"waiver line {w['number']} ({w['path']}) matches no coverage point")


def pct(hit, found):
    return 100.0 * hit / found if found else 0.0


print("RTL coverage, merged over the tests that passed")
print(f"{'file':28s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s} {'excluded':>8s}")
for path, (lf, lh, bf, bh, ex), _, _ in rows:
    print(f"{path:28s} {lh:6d}/{lf:<6d} {pct(lh, lf):6.1f} {bh:6d}/{bf:<6d} {pct(bh, bf):6.1f} {ex:8d}")
lf, lh, bf, bh, ex = totals[:5]
print(f"{'total':28s} {lh:6d}/{lf:<6d} {pct(lh, lf):6.1f} {bh:6d}/{bf:<6d} {pct(bh, bf):6.1f} {ex:8d}")
print()
print("Uncovered lines and branch arms")
for path, _, lines, branches in rows:
    if lines or branches:
        print(f"  {path}: lines {','.join(map(str, lines)) or '-'}; "
              f"branches on lines {','.join(map(str, sorted(set(branches)))) or '-'}")
unhit = []
for file in cover_files:
    print()
    print(f"Cover points of {file}")
    for name in sorted(cover[file]):
        waiver = point_waivers.pop((file, name), None)
        if cover[file][name]:
            state = "HIT   "
            if waiver:
                failures.append(f"waiver line {waiver}: cover point {name} is hit")
        elif waiver:
            state = "WAIVED"
        else:
            state = "UNHIT "
            unhit.append(name)
        print(f"  {state} {name} {cover[file][name]}")
    if not cover[file]:
        failures.append(f"no cover points of {file} were found")
for (file, name), number in point_waivers.items():
    failures.append(f"waiver line {number}: no cover point {name} in {file}")

if not rows or lf == 0 or bf == 0:
    failures.append("no RTL line or branch points were found")
if pct(lh, lf) < float(line_target):
    failures.append(f"line coverage {pct(lh, lf):.1f}% is below {line_target}%")
if pct(bh, bf) < float(branch_target):
    failures.append(f"branch coverage {pct(bh, bf):.1f}% is below {branch_target}%")
if unhit:
    failures.append(f"{len(unhit)} cover points unhit")
print()
for f in failures:
    print(f"FAIL {f}")
print("coverage " + ("FAIL" if failures else "PASS"))
sys.exit(1 if failures else 0)
EOF
report=$?
cat "$out/report.txt"

ran=$(grep -c '^PASS\|^XFAIL' "$summary")
failed=$(grep -c '^FAIL' "$summary")
echo "tests run: $(grep -c . "$summary"), passed and merged: $(grep -c '^PASS' "$summary"), failed: $failed"
echo "build $build, $(($(date +%s) - start)) s, annotated sources in $out/annotated"
[ "$ran" -gt 0 ] || status=1
[ "$failed" -eq 0 ] || status=1
[ $report -eq 0 ] || status=1
exit $status
