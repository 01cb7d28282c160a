#!/bin/sh
set -eu

root=$(pwd)
table=$root/dv/mutants/mutants.tsv
jobs=${MUTANT_JOBS:-4}
separator=$(printf '\037')

# Copy of the tree without its history and build outputs
make_copy() {
  copy=$(mktemp -d)
  tar -C "$root" --exclude=./.git --exclude=./build -cf - . | tar -C "$copy" -xf -
  echo "$copy"
}

# Result of one tests.list line in a copy: PASS, FAIL, BUILD, TIMEOUT or MISSING. The build
# folder is named, because a calling make passes its own on to this one.
run_copy() {
  echo "$2" >"$1/mutant.list"
  make -C "$1" --no-print-directory test TEST_LISTS=mutant.list JOBS=1 BUILD_DIR=build \
    </dev/null >"$1/mutant.log" 2>&1 || true
  cut -d' ' -f1 "$1"/build/test/*/result 2>/dev/null || echo MISSING
}

# ONE BASELINE
if [ "${1:-}" = "--baseline" ]; then
  work=$2
  number=$3
  entry=$(sed -n "${number}p" "$work/entries")
  copy=$(make_copy)
  run_copy "$copy" "$entry" >"$work/baseline.$number"
  rm -rf "$copy"
  exit 0
fi

# ONE ROW
# The fault is written at the line found while planning, which may differ
# from the table's line after an RTL edit.
if [ "${1:-}" = "--row" ]; then
  work=$2
  number=$3
  IFS=$separator read -r id file line at new entry <<EOF
$(sed -n "${number}p" "$work/jobs")
EOF
  copy=$(make_copy)
  NEW=$new awk -v at="$at" 'NR == at { print ENVIRON["NEW"]; next } { print }' \
    "$root/$file" >"$copy/$file"
  run_copy "$copy" "$entry" >"$work/result.$id"
  rm -rf "$copy"
  exit 0
fi

[ -f "$table" ] || { echo "no mutant table at dv/mutants/mutants.tsv" >&2; exit 1; }
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
: >"$work/entries"
: >"$work/jobs"
: >"$work/plan"

# PLAN
# Tabs become unit separators so that empty columns survive read.
awk -F'\t' -v OFS="$separator" '!/^#/ && $1 != "id" && NF > 0 { $1 = $1; print }' "$table" \
  >"$work/rows"
while IFS=$separator read -r id file line old new unit class test waiver; do
  if [ $# -gt 0 ]; then
    case " $* " in
      *" $id "*) ;;
      *) continue ;;
    esac
  fi
  note=""

  if [ -z "$test" ]; then
    note="no catching test named"
  else
    # The blocks share test names, so a row looks only in its own block's list.
    case $file in
      rtl/shaper/*) list=dv/shaper/tests.list ;;
      rtl/acl/*) list=dv/acl/tests.list ;;
      *) list=dv/tests.list ;;
    esac
    entry=$(awk -v name="$test" '{ sub(/#.*/, "") } $1 == name { print; exit }' "$list")
    [ -n "$entry" ] || note="test $test is not in $list"
  fi

  # An edit above the row moves its line. The old text is then taken only
  # where it occurs exactly once in the file.
  at=""
  if [ -z "$note" ]; then
    if [ ! -f "$file" ]; then
      note="line gone ($file is missing)"
    elif [ "$(sed -n "${line}p" "$file")" = "$old" ]; then
      at=$line
    else
      found=$(OLD=$old awk '$0 == ENVIRON["OLD"] { print NR }' "$file")
      if [ -n "$found" ] && [ "$(echo "$found" | wc -l)" -eq 1 ]; then
        at=$found
      else
        note="line gone"
      fi
    fi
  fi

  if [ -n "$note" ]; then
    printf '%s%s%s%s%s%s%s\n' "$id" "$separator" "$file:$line" "$separator" "NOTE" "$separator" "$note" \
      >>"$work/plan"
    continue
  fi

  grep -qxF "$entry" "$work/entries" || echo "$entry" >>"$work/entries"
  printf '%s%s%s%s%s%s%s%s%s%s%s\n' "$id" "$separator" "$file" "$separator" "$line" "$separator" \
    "$at" "$separator" "$new" "$separator" "$entry" >>"$work/jobs"
  printf '%s%s%s%s%s%s%s%s%s%s%s\n' "$id" "$separator" "$file:$at" "$separator" "RUN" "$separator" \
    "$test" "$separator" "$entry" "$separator" "$waiver" >>"$work/plan"
done <"$work/rows"

# RUNS
# Every row is judged against a baseline run of its test on the RTL as it
# stands. The runs go through make, so that under a calling make -j they share
# its job slots. Only a job server on a named pipe is joined, because one on
# file descriptors skips plain recipes.
jobs_option=-j$jobs
case " ${MAKEFLAGS:-} " in
  *" --jobserver-auth=fifo:"*) jobs_option= ;;
esac
entries=$(wc -l <"$work/entries")
rows=$(wc -l <"$work/jobs")
{
  [ "$entries" -eq 0 ] || seq -f "--baseline %g" 1 "$entries"
  [ "$rows" -eq 0 ] || seq -f "--row %g" 1 "$rows"
} | awk -v script="$0" -v work="$work" '
  { all = all " run" NR; rules = rules "run" NR ":\n\t+@sh " script " " $1 " " work " " $2 "\n" }
  END { printf ".PHONY: all%s\nall:%s\n%s", all, all, rules }
' | make -k -s --no-print-directory $jobs_option -f - all || true

# RESULTS
killed=0
survived=0
proved=0
waived=0
unchecked=0
while IFS=$separator read -r id where kind test entry waiver; do
  if [ "$kind" = NOTE ]; then
    echo "NOT RUN  $id $where  $test"
    unchecked=$((unchecked + 1))
    continue
  fi

  number=$(grep -nxF "$entry" "$work/entries" | cut -d: -f1)
  baseline=$(cat "$work/baseline.$number" 2>/dev/null || echo MISSING)
  result=$(cat "$work/result.$id" 2>/dev/null || echo MISSING)
  if [ "$baseline" != PASS ]; then
    echo "NOT RUN  $id $where  $test ends with $baseline without the fault"
    unchecked=$((unchecked + 1))
    continue
  fi

  case $result in
    FAIL)
      echo "KILLED   $id $where  by $test"
      killed=$((killed + 1))
      ;;
    PASS)
      # A row proved equivalent by make mutants-equiv is not a waiver.
      case $waiver in
        "equivalent: proved by "*)
          echo "PROVED   $id $where  survived $test, $waiver"
          proved=$((proved + 1))
          ;;
        ?*)
          echo "WAIVED   $id $where  survived $test: $waiver"
          waived=$((waived + 1))
          ;;
        *)
          echo "SURVIVED $id $where  $test passed"
          survived=$((survived + 1))
          ;;
      esac
      ;;
    BUILD)
      echo "NOT RUN  $id $where  does not build"
      unchecked=$((unchecked + 1))
      ;;
    *)
      echo "NOT RUN  $id $where  $test ended with $result"
      unchecked=$((unchecked + 1))
      ;;
  esac
done <"$work/plan"

echo "$killed killed, $survived survived, $proved proved equivalent, $waived waived, $unchecked not run"
[ "$survived" -eq 0 ] && [ "$unchecked" -eq 0 ] && [ "$waived" -le 2 ] && [ $((killed + proved + waived)) -gt 0 ]
