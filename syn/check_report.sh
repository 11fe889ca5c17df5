#!/usr/bin/env bash
# Synthesis report check

set -euo pipefail

report=${1:?usage: check_report.sh REPORT [TOP]}
top=${2:-pbm_top}
paths_wanted=10
units="top_level ram_macros total"
if [ "$top" = pbm_top ]; then
  units="pbm_ingress pbm_tail_writer pbm_page_alloc pbm_lookahead pbm_replenish
    pbm_mem_port pbm_head_egress pbm_regs $units"
fi
failed=0

fail() {
  echo "check: $*"
  failed=1
}

if [ ! -s "$report" ]; then
  echo "check: $report is missing or empty"
  exit 1
fi

# Look for every section
for section in "Area by unit" "Buffering" "Worst setup slack" "Worst setup paths" "Path details"; do
  grep -qx "## $section" "$report" || fail "section '$section' is missing"
done

# Check each area row
for unit in $units; do
  row=$(awk -v unit="$unit" '/^## Area by unit/{area = 1; next} /^## /{area = 0}
    area && $1 == unit {print; exit}' "$report")
  if ! [[ $row =~ ^$unit\ +[0-9]+\ +[0-9]+\.[0-9]+$ ]]; then
    fail "area row for $unit is missing or unparsed"
  fi
done
macros=$(awk '$1 == "ram_macros" {print $2; exit}' "$report")
if [ "$top" = pbm_top ] && [ "${macros:-0}" -eq 0 ]; then
  fail "the netlist has no RAM macros"
fi

# Check the buffering
grep -qE '^buffers inserted: [0-9]+$' "$report" || fail "buffer count is missing or unparsed"

# Check the slack
slack=$(sed -n 's/^worst setup slack: \(-\?[0-9.]*\) ps$/\1/p' "$report")
if [ -z "$slack" ]; then
  fail "worst setup slack is missing or unparsed"
elif awk -v s="$slack" 'BEGIN { exit !(s > 1e6 || s < -1e6) }'; then
  fail "worst setup slack $slack ps means that no path is constrained"
fi

# Count the paths
# A design with fewer register pairs than wanted lists every pair.
pairs=$(sed -n 's/^register pairs: \([0-9]\+\)$/\1/p' "$report")
stated=$(sed -n 's/^paths listed: \([0-9]\+\)$/\1/p' "$report")
listed=$(grep -cE '^ *[0-9]+ slack -?[0-9.]+ ps, [0-9]+ levels$' "$report" || true)
detailed=$(grep -c '^Startpoint:' "$report" || true)
if [ -z "$pairs" ] || [ -z "$stated" ]; then
  fail "register pair or path count is missing or unparsed"
else
  wanted=$(( pairs < paths_wanted ? pairs : paths_wanted ))
  if [ "$wanted" -eq 0 ] || [ "$listed" -ne "$wanted" ] || [ "$stated" -ne "$listed" ]; then
    fail "$listed paths listed and $stated stated, $wanted wanted from $pairs register pairs"
  fi
fi
[ "$detailed" -eq "$listed" ] || fail "$detailed paths detailed, $listed listed"
if grep -q '(no source attribute)' "$report"; then
  echo "check: note, some path ends have no source attribute"
fi

if [ "$failed" -ne 0 ]; then
  echo "check: $report FAILED"
  exit 1
fi
echo "check: $report passed, worst setup slack $slack ps"
