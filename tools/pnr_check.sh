#!/usr/bin/env bash
set -u

unit=$1
out=$2
macro_names=${MACROS:-}
reports=$out/orfs/reports/asap7/$unit/base
logs=$out/orfs/logs/asap7/$unit/base
checks=$reports/final_checks.txt
netlist=$out/synth/$unit.v

fail() { echo "$1: FAIL ($2)"; }

# FLOW
rc=$(cat "$out/layout.rc" 2>/dev/null || echo "not run")
if [[ $rc == 0 ]]; then
  echo "layout flow: PASS"
else
  fail "layout flow" "exit $rc, see $out/layout.log"
fi

value() { awk -v key="$1" '$1 == key {print $2}' "$checks" 2>/dev/null; }

# CELLS AND CORE AREA
# Fill and tap cells are left out of the count.
cells=$(awk '/^Cell type report/ {on = 1; next}
  on && $1 == "Total" {print total; exit}
  on && $1 != "Fill" && $1 != "Tap" {total += $(NF - 1)}' "$logs/6_report.log" 2>/dev/null)
echo "cells: ${cells:-unknown}"
echo "core area: $(value core_area || true) um2"

# MACROS
# Every macro instance of the synthesized netlist must be in the layout and
# placed.
expected=0
if [[ -n $macro_names && -f $netlist ]]; then
  pattern=$(echo $macro_names | tr ' ' '|')
  expected=$(grep -cE "^ *($pattern) " "$netlist")
fi
macros=$(value macros)
placed=$(value placed_macros)
if [[ -z $macro_names ]]; then
  fail "macros" "no macro list"
elif [[ ! -f $netlist ]]; then
  fail "macros" "no netlist"
elif [[ -z $macros || -z $placed ]]; then
  fail "macros" "not reported"
elif [[ $macros == "$expected" && $placed == "$expected" ]]; then
  echo "macros: PASS ($placed of $expected placed)"
else
  fail "macros" "$placed placed and $macros in the layout, $expected in the netlist"
fi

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
  for kind in setup hold output_hold; do
    slack=$(value "${corner}_$kind")
    label="$corner ${kind/_/ } slack"
    if [[ -z $slack ]]; then
      fail "$label" "not reported"
    elif awk -v s="$slack" 'BEGIN {exit !(s >= 0)}'; then
      echo "$label: PASS ($slack ps)"
    else
      fail "$label" "$slack ps"
    fi
  done
done
