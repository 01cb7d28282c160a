#!/bin/sh
set -eu

table=dv/mutants/mutants.tsv

# Each block draws from its own units' files.
case ${BLOCK:-policer} in
  policer) files="rtl/jt_ing.sv rtl/jt_swp.sv rtl/jt_csr.sv rtl/jt_mem.sv rtl/jt_haz.sv rtl/jt_acc.sv rtl/jt_dec.sv rtl/jt_cnt.sv" ;;
  shaper) files=$(ls rtl/shaper/jt_shp_*.sv | grep -v -e _pkg.sv -e _top.sv -e _ram_) ;;
  acl) files=$(ls rtl/acl/jt_acl_*.sv | grep -v -e _pkg.sv -e _top.sv) ;;
  *) echo "BLOCK is policer, shaper or acl" >&2; exit 2 ;;
esac

count=30
rows=$(grep -c '^M' "$table" 2>/dev/null || true)
rows=${rows:-0}
if [ "${1:-}" = "--add" ] && [ $# -eq 2 ]; then
  count=$2
  [ "$rows" -gt 0 ] || { echo "$table has no rows yet; run the first draw" >&2; exit 1; }
elif [ $# -ne 0 ]; then
  echo "usage: $0 [--add COUNT]" >&2
  exit 2
elif [ "$rows" -gt 0 ]; then
  echo "$table already holds rows; a later draw only adds rows (--add N)" >&2
  exit 1
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# CANDIDATE LINES
# Comments, declarations, resets and lines without a mutable operator are left out.
for file in $files; do
  [ -f "$file" ] || { echo "missing $file" >&2; exit 1; }
  awk -v file="$file" '
    {
      code = $0
      sub(/\/\/.*/, "", code)
      if (code ~ /^[ \t]*(logic|input|output|localparam|parameter|typedef|import|module|endmodule|function|endfunction|`)/) next
      if (code ~ /rst_n/) next
      control = (code ~ /(^|[^a-z_])(if|case|assign)([^a-z_]|$)/ && code ~ /(valid|kind|flag|enable|state|count)/)
      if (control && code !~ /(==|!=| < | > | \+ | - | & | \| | && | \|\| |1.b[01]|if \(|<= .[01];| << )/) next
      if (!control && code !~ /(==|!=| < | > | \+ | - | & | \| | && | \|\| |1.b[01]| << )/) next
      print (control ? "control" : "datapath") "\t" file "\t" NR
    }
  ' "$file"
done >"$work/candidates"

# Lines of an earlier draw are not drawn again.
if [ -f "$table" ]; then
  awk -F'\t' '!/^#/ && $1 != "id" { print $2 "\t" $3 }' "$table" >"$work/drawn"
else
  : >"$work/drawn"
fi
awk -F'\t' 'FILENAME == ARGV[1] { drawn[$1 "\t" $2] = 1; next } !(($2 "\t" $3) in drawn)' \
  "$work/drawn" "$work/candidates" >"$work/free"

# DRAW
# shuf reads a fixed AES-CTR stream, so the draw can be repeated exactly.
# Rows are numbered after the highest id, which a removed row does not lower.
previous=$(awk -F'\t' '/^M[0-9]/ { id = substr($1, 2) + 0; if (id > top) top = id } END { print top + 0 }' "$table")
openssl enc -aes-256-ctr -pass "pass:jesolo-tcm-mutants-$previous" -nosalt </dev/zero 2>/dev/null |
  head -c 1048576 >"$work/random"
half=$((count / 2))
for kind in control datapath; do
  grep "^$kind	" "$work/free" | shuf -n "$half" --random-source="$work/random"
done >"$work/picked"
if [ "$(wc -l <"$work/picked")" -ne $((half * 2)) ]; then
  echo "not enough candidate lines for $count rows" >&2
  exit 1
fi

# FAULTS
# The operators are tried in a fixed order that starts at a different place
# for every row, and the first one that applies to the line is taken.
if [ ! -f "$table" ]; then
  echo "missing $table and its header" >&2
  exit 1
fi
while IFS='	' read -r kind file line; do
  previous=$((previous + 1))
  old=$(sed -n "${line}p" "$file")
  new=$(OLD=$old START=$previous awk 'BEGIN {
    old = ENVIRON["OLD"]
    n = split("==:!= !=:== _<_:_<=_ _>_:_>=_ _+_:_-_ _-_:_+_ _&_:_|_ _|_:_&_ _&&_:_||_ _||_:_&&_ " \
              "1'"'"'b0:1'"'"'b1 1'"'"'b1:1'"'"'b0 if_(!:if_( if_(:if_(! <=_'"'"'0;:<=_'"'"'1; <=_'"'"'1;:<=_'"'"'0; _<<_:_>>_", rule, " ")
    for (k = 0; k < n; k++) {
      split(rule[(ENVIRON["START"] + k) % n + 1], pair, ":")
      from = pair[1]; to = pair[2]
      gsub(/_/, " ", from); gsub(/_/, " ", to)
      at = index(old, from)
      if (at == 0) continue
      if (from == "==" && substr(old, at + 2, 1) == "=") continue
      if (from == "if (" && substr(old, at + 4, 1) == "!") continue
      print substr(old, 1, at - 1) to substr(old, at + length(from))
      exit
    }
  }')
  [ -n "$new" ] || { echo "no operator applies to $file:$line" >&2; exit 1; }
  unit=$(basename "$file" .sv)
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t\t\n' "$previous" "$file" "$line" "$old" "$new" "${unit#jt_}" "$kind"
done <"$work/picked" >>"$table"

echo "$count rows added to $table"
