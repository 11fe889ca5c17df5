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
for section in "Area by unit" "Buffering" "Worst slack by corner" "Reset paths" \
  "Worst setup paths" "Path details" "Check details"; do
  grep -qx "## $section" "$report" || fail "section '$section' is missing"
done

# Print one section
section() {
  awk -v name="$1" '$0 == "## " name {inside = 1; next} /^## /{inside = 0} inside' "$report"
}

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
grep -qE '^hold buffers inserted: [0-9]+$' "$report" || fail "hold buffer count is missing or unparsed"

# Check the slack of every check at every corner
# Recovery and removal have no path only in a netlist without reset flops.
flops=$(sed -n 's/^asynchronous reset flops: \([0-9]\+\)$/\1/p' "$report")
if [ -z "$flops" ]; then
  fail "reset flop count is missing or unparsed"
  flops=0
elif [ "$top" = pbm_top ] && [ "$flops" -eq 0 ]; then
  fail "the netlist has no reset flops"
fi
summary=""
checked=0
for check in setup hold recovery removal; do
  for corner in WC BC; do
    line=$(grep -E "^$check $corner: " "$report" || true)
    slack=$(sed -n 's/^[a-z]* [A-Z]*: worst \(-\?[0-9]\+\.[0-9]\) ps, [0-9]\+ failing endpoints$/\1/p' \
      <<< "$line")
    if [ "$line" = "$check $corner: no path" ] && [ "$check" != setup ] \
      && [ "$check" != hold ] && [ "$flops" -eq 0 ]; then
      summary="$summary, $check $corner none"
    elif [ -z "$slack" ]; then
      fail "$check slack at $corner is missing or unparsed"
    else
      summary="$summary, $check $corner $slack ps"
      [ "$check" = setup ] || checked=$((checked + 1))
      if awk -v s="$slack" 'BEGIN { exit !(s > 1e6) }'; then
        fail "$check slack at $corner is $slack ps, so no path is constrained"
      elif awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
        fail "$check slack at $corner is negative, $slack ps"
      fi
    fi
  done
done

# Check the reset used as data
reset_lines=$(section "Reset paths" | grep '^rst_ni to ' || true)
while read -r line; do
  [ -n "$line" ] || continue
  if [[ $line =~ ^rst_ni\ to\ [^:]+:\ setup\ WC\ (-?[0-9]+\.[0-9])\ ps,\ hold\ BC\ (-?[0-9]+\.[0-9])\ ps$ ]] \
    || [[ $line =~ ^rst_ni\ to\ register\ data\ pins:\ setup\ WC\ (-?[0-9]+\.[0-9])\ ps,\ [0-9]+\ endpoints$ ]]; then
    for value in "${BASH_REMATCH[@]:1}"; do
      if awk -v s="$value" 'BEGIN { exit !(s < 0) }'; then
        fail "negative reset path slack: $line"
      fi
    done
  elif [ "$line" != "rst_ni to register data pins: no path" ]; then
    fail "reset path line unparsed: $line"
  fi
done <<< "$reset_lines"
grep -q '^rst_ni to register data pins: ' <<< "$reset_lines" \
  || fail "reset path to register data pins is missing"
if [ "$top" = pbm_top ]; then
  for port in s_axis_tready_o deq_ready_o m_axi_rready_o m_axi_bready_o; do
    grep -q "^rst_ni to $port: setup WC -\?[0-9.]* ps, hold BC -\?[0-9.]* ps$" <<< "$reset_lines" \
      || fail "reset path to $port is missing"
  done
fi

# Count the paths
# A design with fewer register pairs than wanted lists every pair.
pairs=$(sed -n 's/^register pairs: \([0-9]\+\)$/\1/p' "$report")
stated=$(sed -n 's/^paths listed: \([0-9]\+\)$/\1/p' "$report")
listed=$(grep -cE '^ *[0-9]+ slack -?[0-9.]+ ps, [0-9]+ levels$' "$report" || true)
detailed=$(section "Path details" | grep -c '^Startpoint:' || true)
if [ -z "$pairs" ] || [ -z "$stated" ]; then
  fail "register pair or path count is missing or unparsed"
else
  wanted=$(( pairs < paths_wanted ? pairs : paths_wanted ))
  if [ "$wanted" -eq 0 ] || [ "$listed" -ne "$wanted" ] || [ "$stated" -ne "$listed" ]; then
    fail "$listed paths listed and $stated stated, $wanted wanted from $pairs register pairs"
  fi
fi
[ "$detailed" -eq "$listed" ] || fail "$detailed paths detailed, $listed listed"
checks_stated=$(sed -n 's/^paths detailed: \([0-9]\+\)$/\1/p' "$report")
checks_detailed=$(section "Check details" | grep -c '^Startpoint:' || true)
if [ "${checks_stated:-x}" != "$checked" ] || [ "$checks_detailed" -ne "$checked" ]; then
  fail "$checks_detailed check paths detailed and ${checks_stated:-none} stated, $checked wanted"
fi
if grep -q '(no source attribute)' "$report"; then
  echo "check: note, some path ends have no source attribute"
fi

if [ "$failed" -ne 0 ]; then
  echo "check: $report FAILED"
  exit 1
fi
echo "check: $report passed${summary}"
