#!/bin/sh
# =============================================================================
# syn_summary.sh : result line of one gatesyn run
# =============================================================================
# Usage: syn_summary.sh TOP LOG [SUMMARY]
# A run without the result note FLOW-040, or with negative slack, exits 1.

top=$1
log=$2
summary=$3

# Result note
result=$(grep -m1 '\[FLOW-040\]' "$log")
if [ -z "$result" ]; then
  echo "$top: no result note (FLOW-040) in $log"
  grep -E 'ERROR|FLOW-001' "$log" | head -n 10
  [ -n "$summary" ] && printf '%-18s %s\n' "$top" "no result" >> "$summary"
  exit 1
fi

# Figures
cells=$(echo "$result" | sed -n 's/.*\] \([0-9]*\) cells.*/\1/p')
registers=$(echo "$result" | sed -n 's/.* \([0-9]*\) of them registers.*/\1/p')
area=$(echo "$result" | sed -n 's/.* area \([0-9.]*\);.*/\1/p')
spare=$(echo "$result" | sed -n 's/.* met with \([0-9]*\) ps to spare.*/\1/p')
missed=$(echo "$result" | sed -n 's/.* missed by \([0-9]*\) ps.*/\1/p')

# A miss of under 1 ps is printed as -0 and still fails.
if [ -n "$spare" ]; then
  slack=$spare
  met=1
elif [ -n "$missed" ]; then
  slack=-$missed
  met=0
else
  echo "$top: slack not found in: $result"
  [ -n "$summary" ] && printf '%-18s %s\n' "$top" "slack not parsed" >> "$summary"
  exit 1
fi

# Report line
latest=$(grep -m1 '\[FLOW-046\]' "$log" | sed -n 's/.*latest path runs from \([^,;]*\).*/\1/p')

line=$(printf '%-18s %8s %8s %10s %8s' "$top" "$cells" "$registers" "$area" "$slack")
echo "$line"
echo "  latest path: $latest"
[ -n "$summary" ] && echo "$line  $latest" >> "$summary"

[ "$met" -eq 1 ]
