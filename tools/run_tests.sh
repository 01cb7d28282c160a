#!/bin/sh
set -eu

root=$(pwd)
timeout_seconds=${TEST_TIMEOUT:-3600}
separator=$(printf '\037')

# ONE TEST
if [ "${1:-}" = "--one" ]; then
  jobs_file=$2
  number=$3
  line=$(sed -n "${number}p" "$jobs_file")
  IFS=$separator read -r name build seed plusargs known folder <<EOF2
$line
EOF2
  rm -rf "$folder"
  mkdir -p "$folder"

  case $build in
    small) params=$PARAMS_small ;;
    1k) params=$PARAMS_1k ;;
    full) params=$PARAMS_full ;;
    shp_small) params=$PARAMS_shp_small ;;
    shp_1k) params=$PARAMS_shp_1k ;;
    shp_full) params=$PARAMS_shp_full ;;
    acl_small) params=$PARAMS_acl_small ;;
    acl_reduced) params=$PARAMS_acl_reduced ;;
    acl_full) params=$PARAMS_acl_full ;;
  esac
  # A run with +FOUR_STATE starts from X instead of a random two-state start.
  start_state=two
  case " $plusargs " in
    *" +FOUR_STATE "*) start_state=four ;;
  esac
  case $build in
    unit/*)
      unit=${build#unit/}
      set -- -F "$root/dv/$build/files.f" --top "tb_$unit"
      [ "$start_state" = four ] || set -- "$@" "--two-state=random:$seed" --two-state-module "$unit"
      ;;
    shp_*)
      set -- -F "$root/rtl/shaper/jt_shp_sim.f" -F "$root/$SHP_TB_LIST" --top tb_shp $params
      [ "$start_state" = four ] || set -- "$@" "--two-state=random:$seed" --two-state-module jt_shp_top
      ;;
    acl_*)
      set -- -F "$root/rtl/acl/jt_acl_sim.f" -F "$root/$ACL_TB_LIST" --top tb_acl $params
      [ "$start_state" = four ] || set -- "$@" "--two-state=random:$seed" --two-state-module jt_acl_top
      ;;
    *)
      set -- -F "$root/rtl/jt_sim.f" -F "$root/$TB_LIST" "$root/dv/tb/jt_regs_dpi.c" \
        --c-include "$root/sw" --top tb $params \
        "--two-state=random:$seed" --two-state-module jt_top
      ;;
  esac

  start=$(date +%s)
  build_status=0
  status=0
  # shellcheck disable=SC2086
  (cd "$folder" && exec poppy sim --lint-only "$@") >"$folder/build.log" 2>&1 || build_status=$?
  if [ "$build_status" -eq 0 ]; then
    # shellcheck disable=SC2086
    (cd "$folder" && exec timeout "$timeout_seconds" poppy sim "$@" --stop-after-errors 200 --seed "$seed" "+TEST=$name" $plusargs) \
      >"$folder/sim.log" 2>&1 || status=$?
  fi
  seconds=$(($(date +%s) - start))

  # Error lines fail a test even where the exit status is zero.
  result=PASS
  note=${known:+  known-fail: $known}
  if [ "$build_status" -ne 0 ]; then
    result=BUILD
    note="$note  (build error, see build.log)"
  elif [ "$status" -eq 124 ]; then
    result=TIMEOUT
    note="$note  (time-out after ${timeout_seconds}s)"
  elif [ ! -s "$folder/sim.log" ]; then
    result=FAIL
    note="$note  (empty log)"
  elif [ "$status" -ne 0 ] || grep -q '^\(ERROR\|FATAL\):' "$folder/sim.log"; then
    result=FAIL
  fi
  echo "$result $seconds" >"$folder/result"
  shown=$result
  [ "$result" = PASS ] || shown=FAIL
  printf '%s %-32s %10s %6ss%s\n' "$shown" "$name" "$seed" "$seconds" "$note"
  exit 0
fi

# LIST
if [ $# -ne 3 ]; then
  echo "usage: $0 LIST OUTPUT_FOLDER JOBS" >&2
  exit 2
fi
list=$1
output=$2
jobs=$3
mkdir -p "$output"
jobs_file=$output/jobs.txt

awk -v output="$output" '
  {
    line = $0
    known = ""
    split_at = index(line, "#")
    if (split_at > 0) {
      comment = substr(line, split_at + 1)
      line = substr(line, 1, split_at - 1)
      if (comment ~ /^[ \t]*known-fail:/) {
        sub(/^[ \t]*known-fail:[ \t]*/, "", comment)
        known = comment
        if (known == "") {
          print FILENAME ":" NR ": known-fail without a reason" > "/dev/stderr"
          bad = 1
        }
      }
    }
    count = split(line, field, /[ \t]+/)
    first = (field[1] == "") ? 2 : 1
    if (count < first) next
    if (count - first + 1 < 3) {
      print FILENAME ":" NR ": expected name build seed [plusargs]" > "/dev/stderr"
      bad = 1
      next
    }
    name = field[first]
    build = field[first + 1]
    seed = field[first + 2]
    if (build !~ /^((shp_)?(small|1k|full)|acl_(small|reduced|full)|unit\/[A-Za-z0-9_]+)$/ || seed !~ /^[0-9]+$/) {
      print FILENAME ":" NR ": bad build or seed in: " $0 > "/dev/stderr"
      bad = 1
      next
    }
    plusargs = ""
    for (i = first + 3; i <= count; i++) {
      if (field[i] != "") plusargs = plusargs (plusargs == "" ? "" : " ") field[i]
    }
    folder = name "_" build "_" seed
    gsub(/\//, "-", folder)
    if (folder in seen) {
      print FILENAME ":" NR ": " name " on " build " with seed " seed " is listed twice" > "/dev/stderr"
      bad = 1
    }
    seen[folder] = 1
    rank = build ~ /full$/ ? 0 : build ~ /^(unit\/|(shp_)?1k$|acl_reduced$)/ ? 1 : 2
    printf "%d\037%s\037%s\037%s\037%s\037%s\037%s/%s\n", rank, name, build, seed, plusargs, known, output, folder
  }
  END { exit bad }
' "$list" >"$jobs_file.ranked"

# The full builds hold the longest runs and the 1k builds the next longest, so they start first.
sort -s -t"$separator" -k1,1n "$jobs_file.ranked" | cut -d"$separator" -f2- >"$jobs_file"
rm "$jobs_file.ranked"

total=$(wc -l <"$jobs_file")
if [ "$total" -eq 0 ]; then
  echo "no test in $list"
  exit 1
fi

# Jobs run under make, so that under a calling make -j they share its job slots. Only a job
# server on a named pipe is joined, because one on file descriptors skips plain recipes.
jobs_option=-j$jobs
case " ${MAKEFLAGS:-} " in
  *" --jobserver-auth=fifo:"*) jobs_option= ;;
esac
seq 1 "$total" | awk -v script="$0" -v jobs_file="$jobs_file" '
  { all = all " " $1; rules = rules $1 ":\n\t@sh " script " --one " jobs_file " " $1 "\n" }
  END { printf ".PHONY: all%s\nall:%s\n%s", all, all, rules }
' | make -k -s --no-print-directory $jobs_option -f - all || true

# SUMMARY
passed=0
failed=0
known_failed=0
while IFS=$separator read -r name build seed plusargs known folder; do
  result=$(cut -d' ' -f1 "$folder/result" 2>/dev/null || echo MISSING)
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
  elif [ "$result" != MISSING ] && [ -n "$known" ]; then
    known_failed=$((known_failed + 1))
  else
    [ "$result" = MISSING ] && echo "FAIL $name $seed: no result"
    failed=$((failed + 1))
  fi
done <"$jobs_file"

echo "$known_failed known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
