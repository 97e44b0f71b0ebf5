#!/usr/bin/env bash
set -u

unit=$1
out=$2
reports=$out/orfs/reports/asap7/$unit/base
logs=$out/orfs/logs/asap7/$unit/base
checks=$reports/final_checks.txt

fail() { echo "$1: FAIL ($2)"; }

# FLOW
rc=$(cat "$out/layout.rc" 2>/dev/null || echo "not run")
if [[ $rc == 0 ]]; then
  echo "layout flow: PASS"
else
  fail "layout flow" "exit $rc, see $out/layout.log"
fi

# CELLS
# Fill and tap cells are left out of the count.
cells=$(awk '/^Cell type report/ {on = 1; next}
  on && $1 == "Total" {print total; exit}
  on && $1 != "Fill" && $1 != "Tap" {total += $(NF - 1)}' "$logs/6_report.log" 2>/dev/null)
echo "cells: ${cells:-unknown}"

value() { awk -v key="$1" '$1 == key {print $2}' "$checks" 2>/dev/null; }

# ROUTING
nets=$(value signal_nets)
open=$(value open_nets)
if [[ -z $open || -z $nets ]]; then
  fail "routing" "no net count"
elif [[ $open == 0 ]]; then
  echo "routing: PASS ($nets nets, 0 open)"
else
  fail "routing" "$open of $nets nets open"
fi

# The router leaves an empty DRC report when it ends clean; its last count
# must agree.
drc_rpt=$reports/5_route_drc.rpt
drc_log=$(grep -h 'DRT-0199' "$logs/5_2_route.log" 2>/dev/null | tail -1 | sed 's/.*= *\([0-9]*\).*/\1/')
if [[ ! -f $drc_rpt || -z $drc_log ]]; then
  fail "router DRC" "no report"
else
  drc_entries=$(grep -c 'violation type' "$drc_rpt")
  if [[ $drc_entries == 0 && $drc_log == 0 ]]; then
    echo "router DRC: PASS (0 violations)"
  else
    fail "router DRC" "$drc_log violations, $drc_entries in the report"
  fi
fi

# SLACK
for corner in WC BC; do
  for kind in setup hold; do
    slack=$(value "${corner}_$kind")
    if [[ -z $slack ]]; then
      fail "$corner $kind slack" "not reported"
    elif awk -v s="$slack" 'BEGIN {exit !(s >= 0)}'; then
      echo "$corner $kind slack: PASS ($slack ps)"
    else
      fail "$corner $kind slack" "$slack ps"
    fi
  done
done
