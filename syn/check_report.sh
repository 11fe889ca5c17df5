#!/usr/bin/env bash
# Synthesis report check

set -euo pipefail

report=${1:?usage: check_report.sh REPORT}
paths_wanted=20
units="pbm_ingress pbm_tail_writer pbm_page_alloc pbm_lookahead pbm_replenish
  pbm_mem_port pbm_head_egress pbm_regs top_level ram_macros total"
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
for section in "Area by unit" "Worst setup slack" "Worst setup paths" "Path details"; do
  grep -qx "## $section" "$report" || fail "section '$section' is missing"
done

# Check each area row
for unit in $units; do
  row=$(awk -v unit="$unit" '/^## Area by unit/{area = 1; next} /^## /{area = 0}
    area && $1 == unit' "$report")
  if ! [[ $row =~ ^$unit\ +[0-9]+\ +[0-9]+\.[0-9]+$ ]]; then
    fail "area row for $unit is missing or unparsed"
  fi
done
macros=$(awk '$1 == "ram_macros" {print $2; exit}' "$report")
[ "${macros:-0}" -gt 0 ] || fail "the netlist has no RAM macros"

# Check the slack
slack=$(sed -n 's/^worst setup slack: \(-\?[0-9.]*\) ps$/\1/p' "$report")
if [ -z "$slack" ]; then
  fail "worst setup slack is missing or unparsed"
elif awk -v s="$slack" 'BEGIN { exit !(s > 1e6 || s < -1e6) }'; then
  fail "worst setup slack $slack ps means that no path is constrained"
fi

# Count the paths
listed=$(grep -cE '^ *[0-9]+ slack -?[0-9.]+ ps, [0-9]+ levels$' "$report" || true)
detailed=$(grep -c '^Startpoint:' "$report" || true)
[ "$listed" -eq "$paths_wanted" ] || fail "$listed paths listed, $paths_wanted wanted"
[ "$detailed" -eq "$paths_wanted" ] || fail "$detailed paths detailed, $paths_wanted wanted"
if grep -q '(no source attribute)' "$report"; then
  echo "check: note, some path ends have no source attribute"
fi

if [ "$failed" -ne 0 ]; then
  echo "check: $report FAILED"
  exit 1
fi
echo "check: $report passed, worst setup slack $slack ps"
