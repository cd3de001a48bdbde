#!/bin/sh
# =============================================================================
# pnr_summary.sh : sign-off figures of one routed unit
# =============================================================================
# Usage: pnr_summary.sh UNIT REPORT_DIR
# A missing report, a violation count above zero or negative slack exits 1.

unit=$1
reports=$2
finish=$reports/6_finish.rpt
drc=$reports/5_route_drc.rpt

if [ ! -s "$finish" ]; then
  echo "$unit: no final report in $reports"
  exit 1
fi

# Setup and hold
setup=$(grep -m1 '^worst slack max' "$finish" | awk '{print $4}')
hold=$(awk '/report_checks -path_delay min$/ {found = 1} found && /slack \(/ {print $1; exit}' "$finish")
counts=$(grep 'violation count' "$finish" | awk '{sum += $NF} END {print sum + 0}')

# Router
drc_lines=0
[ -f "$drc" ] && drc_lines=$(grep -c . "$drc")

echo "$unit: worst over both corners: setup slack $setup ps, hold slack $hold ps, violations $counts, router DRC lines $drc_lines"

if [ -z "$setup" ] || [ -z "$hold" ]; then
  echo "$unit: slack not found in $finish"
  exit 1
fi

awk -v setup="$setup" -v hold="$hold" -v counts="$counts" -v drc="$drc_lines" \
  'BEGIN {exit !(setup >= 0 && hold >= 0 && counts == 0 && drc == 0)}'
