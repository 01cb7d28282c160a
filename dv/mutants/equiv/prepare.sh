#!/bin/sh
set -eu

[ $# -eq 2 ] || { echo "usage: $0 ID DIR" >&2; exit 2; }
id=$1
out=$2
table=dv/mutants/mutants.tsv

# ROW
field() {
  awk -F'\t' -v id="$id" -v column="$1" '$1 == id { print $column }' "$table"
}
file=$(field 2)
line=$(field 3)
old=$(field 4)
new=$(field 5)
[ -n "$file" ] || { echo "$id is not a row of $table" >&2; exit 1; }
[ -f "$file" ] || { echo "$id: $file is missing" >&2; exit 1; }

# LINE
# A moved line is found by its old text where that occurs exactly once, as in run.sh.
if [ "$(sed -n "${line}p" "$file")" = "$old" ]; then
  at=$line
else
  at=$(OLD=$old awk '$0 == ENVIRON["OLD"] { print NR }' "$file")
  if [ -z "$at" ] || [ "$(echo "$at" | wc -l)" -ne 1 ]; then
    echo "$id: line gone from $file" >&2
    exit 1
  fi
fi

# COPIES
# gold holds the RTL as it stands and gate the same tree with the row applied.
rm -rf "$out/gold" "$out/gate" "$out/mutant"
mkdir -p "$out/gold" "$out/gate" "$out/mutant"
cp -R rtl/. "$out/gold/"
cp -R rtl/. "$out/gate/"
unit_file=${file#rtl/}
NEW=$new awk -v at="$at" 'NR == at { print ENVIRON["NEW"]; next } { print }' "$file" \
  >"$out/gate/$unit_file"

changed=$(diff -r "$out/gold" "$out/gate" | grep -c '^[<>]' || true)
if [ "$changed" -ne 2 ]; then
  echo "$id: the copies differ in $changed lines, not in the row's line alone" >&2
  exit 1
fi

# RENAMED UNIT
# A miter elaborates both versions at once, so the faulty one gets its own module name.
module=$(basename "$file" .sv)
sed "s/^module $module\$/module ${module}_mutant/" "$out/gate/$unit_file" \
  >"$out/mutant/${module}_mutant.sv"
if [ "$(grep -c "^module ${module}_mutant\$" "$out/mutant/${module}_mutant.sv")" -ne 1 ]; then
  echo "$id: no single module $module in $file" >&2
  exit 1
fi

echo "$id: $file line $at changed in $out/gate"
