#!/usr/bin/env bash
# Draw mutant lines for one unit and append them to the mutant table
#
# usage: dv/mutants/draw.sh UNIT COUNT [FILE...]
# Lines are drawn with shuf from the unit's RTL files, from control and
# data lines so that the table stays half control, and each line's fault
# is drawn from the fixed operator list in operators.txt. Rows are only
# ever added.
set -euo pipefail
cd "$(dirname "$0")/../.."

unit=$1
count=$2
shift 2
table=dv/mutants/mutants.tsv
operators=dv/mutants/operators.txt

# Number the new rows after the last one
[ -f "$table" ] || printf 'id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest\twaiver\n' > "$table"
last=$(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -n 1)
next=$(( 10#${last:-0} + 1 ))

# Keep each draw repeatable for a given unit and first row
# Hash the seed into the stream, because shuf decides a small draw from its
# first bytes, which a repeated seed text shares with every other seed.
seed="armadale-$unit-$next"
random_source() {
  python3 -c 'import hashlib, signal, sys
signal.signal(signal.SIGPIPE, signal.SIG_DFL)
seed = sys.argv[1].encode()
sys.stdout.buffer.write(b"".join(hashlib.sha256(seed + block.to_bytes(4, "big")).digest() for block in range(2048)))' "$seed"
}

# List candidate lines of the unit's files
files=${*:-$(ls rtl/pbm_"$unit".sv rtl/pbm_"$unit"_*.sv 2>/dev/null || true)}
[ -n "$files" ] || { echo "draw: no RTL for unit $unit"; exit 1; }
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
# Leave out lines that a row of the table already mutates
python3 dv/mutants/candidates.py --skip "$table" "$operators" $files > "$candidates"

# Draw control lines until they make up half of the table
rows=$(tail -n +2 "$table" | wc -l)
controls=$(tail -n +2 "$table" | cut -f3 | grep -c '^control$' || true)
control=$(( (rows + count + 1) / 2 - controls ))
(( control < 0 )) && control=0
(( control > count )) && control=$count
data=$(( count - control ))
drawn=$(mktemp)
{ grep -P '^control\t' "$candidates" | shuf -n "$control" --random-source=<(random_source) || true
  grep -P '^data\t' "$candidates" | shuf -n "$data" --random-source=<(random_source) || true
} > "$drawn"

# Pick one operator per line and append the row
while IFS=$'\t' read -r class file line_number ops; do
  op=$(tr ',' '\n' <<< "$ops" | shuf -n 1 --random-source=<(random_source))
  python3 dv/mutants/candidates.py --apply "$operators" "$file" "$line_number" "$op" \
    | awk -v id="$(printf 'M%02d' "$next")" -v unit="$unit" -v class="$class" -v file="$file" -v line="$line_number" -v op="$op" \
        -F'\t' '{ printf "%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\t\n", id, unit, class, file, line, op, $1, $2 }' >> "$table"
  echo "draw: M$(printf '%02d' "$next") $file:$line_number $class $op"
  next=$(( next + 1 ))
done < "$drawn"
rm -f "$drawn"
