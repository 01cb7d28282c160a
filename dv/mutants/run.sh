#!/bin/sh
set -eu

root=$(pwd)
table=$root/dv/mutants/mutants.tsv
[ -f "$table" ] || { echo "no mutant table at dv/mutants/mutants.tsv" >&2; exit 1; }

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
rows=$work/rows
baselines=$work/baselines
: >"$baselines"

# Copy of the tree without its history and build outputs
make_copy() {
  copy=$(mktemp -d)
  tar -C "$root" --exclude=./.git --exclude=./build -cf - . | tar -C "$copy" -xf -
  echo "$copy"
}

# Result of one tests.list line in a copy: PASS, FAIL, BUILD, TIMEOUT or MISSING
run_copy() {
  echo "$2" >"$1/mutant.list"
  make -C "$1" --no-print-directory test TEST_LIST=mutant.list JOBS=1 \
    </dev/null >"$1/mutant.log" 2>&1 || true
  cut -d' ' -f1 "$1"/build/test/*/result 2>/dev/null || echo MISSING
}

killed=0
survived=0
waived=0
unchecked=0

# Tabs become unit separators so that empty columns survive read.
separator=$(printf '\037')
awk -F'\t' -v OFS="$separator" '!/^#/ && $1 != "id" { $1 = $1; print }' "$table" >"$rows"
while IFS=$separator read -r id file line old new unit class test waiver; do
  if [ $# -gt 0 ]; then
    case " $* " in
      *" $id "*) ;;
      *) continue ;;
    esac
  fi

  if [ -z "$test" ]; then
    echo "NOT RUN  $id $file:$line  no catching test named"
    unchecked=$((unchecked + 1))
    continue
  fi
  entry=$(awk -v name="$test" '{ sub(/#.*/, "") } $1 == name { print; exit }' dv/tests.list)
  if [ -z "$entry" ]; then
    echo "NOT RUN  $id $file:$line  test $test is not in dv/tests.list"
    unchecked=$((unchecked + 1))
    continue
  fi

  # BASELINE
  # A kill counts only where the same test passes on the RTL as it stands.
  baseline=$(sed -n "s/^$test //p" "$baselines")
  if [ -z "$baseline" ]; then
    copy=$(make_copy)
    baseline=$(run_copy "$copy" "$entry")
    rm -rf "$copy"
    echo "$test $baseline" >>"$baselines"
  fi
  if [ "$baseline" != PASS ]; then
    echo "NOT RUN  $id $file:$line  $test ends with $baseline without the fault"
    unchecked=$((unchecked + 1))
    continue
  fi

  # FAULT
  copy=$(make_copy)
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    echo "NOT RUN  $id $file:$line  line gone"
    unchecked=$((unchecked + 1))
    rm -rf "$copy"
    continue
  fi
  NEW=$new awk -v at="$line" 'NR == at { print ENVIRON["NEW"]; next } { print }' \
    "$root/$file" >"$copy/$file"
  result=$(run_copy "$copy" "$entry")
  rm -rf "$copy"

  case $result in
    FAIL)
      echo "KILLED   $id $file:$line  by $test"
      killed=$((killed + 1))
      ;;
    PASS)
      if [ -n "$waiver" ]; then
        echo "WAIVED   $id $file:$line  survived $test: $waiver"
        waived=$((waived + 1))
      else
        echo "SURVIVED $id $file:$line  $test passed"
        survived=$((survived + 1))
      fi
      ;;
    BUILD)
      echo "NOT RUN  $id $file:$line  does not build"
      unchecked=$((unchecked + 1))
      ;;
    *)
      echo "NOT RUN  $id $file:$line  $test ended with ${result:-no result}"
      unchecked=$((unchecked + 1))
      ;;
  esac
done <"$rows"

echo "$killed killed, $survived survived, $waived waived, $unchecked not run"
[ "$survived" -eq 0 ] && [ "$unchecked" -eq 0 ] && [ $((killed + waived)) -gt 0 ]
