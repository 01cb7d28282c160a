#!/bin/sh
set -eu

root=$(pwd)
separator=$(printf '\037')
timeout_seconds=${COVERAGE_TIMEOUT:-900}
waivers=$root/dv/coverage/jt_coverage.vlt
flags="--binary --timing --assert --coverage-line --coverage-user --x-assign unique --x-initial unique
  -Wno-fatal"

# ONE RUN
if [ "${1:-}" = "--one" ]; then
  jobs_file=$2
  number=$3
  line=$(sed -n "${number}p" "$jobs_file")
  IFS=$separator read -r name build seed plusargs folder <<EOF2
$line
EOF2
  rm -rf "$folder"
  mkdir -p "$folder"
  case $build in
    unit/*) binary=$COVERAGE_OUT/build/unit-${build#unit/}/Vtb_${build#unit/} ;;
    *) binary=$COVERAGE_OUT/build/$build/Vtb ;;
  esac

  start=$(date +%s)
  status=0
  case $build in
    unit/*) test_args= ;;
    *) test_args="+TEST=$name" ;;
  esac
  # shellcheck disable=SC2086
  (cd "$folder" && exec timeout "$timeout_seconds" "$binary" $test_args $plusargs \
    "+verilator+seed+$seed" +verilator+rand+reset+2 +verilator+coverage+file+coverage.dat) \
    >"$folder/sim.log" 2>&1 || status=$?
  seconds=$(($(date +%s) - start))

  # A run counts only with a clean exit, no error line, its own pass line and coverage data.
  result=PASS
  note=
  if [ "$status" -eq 124 ]; then
    result=FAIL
    note="time-out after ${timeout_seconds}s"
  elif [ "$status" -ne 0 ]; then
    result=FAIL
    note="exit status $status"
  elif grep -q '^%\(Error\|Fatal\)' "$folder/sim.log"; then
    result=FAIL
    note="error line in sim.log"
  elif [ -n "$test_args" ] && ! grep -q "^$name: PASSED" "$folder/sim.log"; then
    result=FAIL
    note="no pass line"
  elif [ ! -s "$folder/coverage.dat" ]; then
    result=FAIL
    note="no coverage data"
  fi
  echo "$result" >"$folder/result"
  printf '%s %-24s %-10s %4s %5ss  %s\n' "$result" "$name" "$build" "$seed" "$seconds" "$note"
  exit 0
fi

if [ $# -ne 3 ]; then
  echo "usage: $0 LIST OUTPUT_FOLDER JOBS" >&2
  exit 2
fi
list=$1
output=$2
jobs=$3
minimum=${COVERAGE_MIN:?}
for tool in verilator verilator_coverage; do
  command -v $tool >/dev/null || { echo "$tool not found"; exit 1; }
done
rm -rf "$output"
mkdir -p "$output/build" "$output/runs"
output=$(cd "$output" && pwd)

# EXCLUSION REASONS
awk '
  /^[ \t]*coverage_off/ && previous !~ /^[ \t]*\/\/.*[A-Za-z]/ {
    print FILENAME ":" NR ": exclusion without a reason on the line above"
    bad = 1
  }
  { previous = $0 }
  END { exit bad }
' "$waivers"

# RUN SELECTION
# The full build is left out for its run time. Known failures are left out because a failing run
# proves nothing about the lines it reached.
jobs_file=$output/jobs.txt
awk -v output="$output/runs" '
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
      }
    }
    count = split(line, field, /[ \t]+/)
    first = (field[1] == "") ? 2 : 1
    if (count < first + 2) next
    name = field[first]
    build = field[first + 1]
    seed = field[first + 2]
    if (build !~ /^(small|1k|unit\/[A-Za-z0-9_]+)$/) {
      print "skipped " name " " build " " seed ": not run on the " build " build" > "/dev/stderr"
      next
    }
    if (known != "") {
      print "skipped " name " " build " " seed ": known failure, " known > "/dev/stderr"
      next
    }
    plusargs = ""
    for (i = first + 3; i <= count; i++)
      if (field[i] != "") plusargs = plusargs (plusargs == "" ? "" : " ") field[i]
    folder = name "_" build "_" seed
    gsub(/\//, "-", folder)
    printf "%s\037%s\037%s\037%s\037%s/%s\n", name, build, seed, plusargs, output, folder
  }
' "$list" >"$jobs_file" 2>"$output/skipped.txt"

# Unit testbenches that the list does not name run once with seed 1.
for folder in dv/unit/*/; do
  unit=$(basename "$folder")
  if ! cut -d"$separator" -f2 "$jobs_file" | grep -qx "unit/$unit"; then
    printf '%s\037%s\037%s\037%s\037%s/%s\n' "$unit" "unit/$unit" 1 "" "$output/runs" \
      "${unit}_unit-${unit}_1" >>"$jobs_file"
  fi
done
cat "$output/skipped.txt"

# BUILDS
start=$(date +%s)
for build in $(cut -d"$separator" -f2 "$jobs_file" | sort -u); do
  folder=$output/build/$(echo "$build" | tr / -)
  case $build in
    small) set -- --top-module tb $PARAMS_small -F rtl/jt_sim.f -F "$TB_LIST" \
      dv/tb/jt_regs_dpi.c -CFLAGS "-I$root/sw" dv/coverage/jt_cover_points.sv ;;
    1k) set -- --top-module tb $PARAMS_1k -F rtl/jt_sim.f -F "$TB_LIST" \
      dv/tb/jt_regs_dpi.c -CFLAGS "-I$root/sw" dv/coverage/jt_cover_points.sv ;;
    # Unit file lists are rewritten relative to the repository, so that an RTL file has one
    # name in every build and its points merge with those of the top level.
    unit/*)
      (cd "dv/$build" && while read -r entry; do
        case $entry in
          '' | //*) ;;
          [-+]*) echo "$entry" ;;
          *) realpath -m --relative-to="$root" "$entry" ;;
        esac
      done <files.f) >"$folder.f"
      set -- --top-module "tb_${build#unit/}" -f "$folder.f"
      ;;
  esac
  # shellcheck disable=SC2086
  verilator $flags -j "$jobs" -Mdir "$folder" "$waivers" "$@" >"$folder.log" 2>&1 &
  echo "$! $build" >>"$output/build/pids"
done
build_failed=0
while read -r pid build; do
  if ! wait "$pid"; then
    echo "BUILD $build failed, see build/$(echo "$build" | tr / -).log"
    grep -m 5 '^%Error' "$output/build/$(echo "$build" | tr / -).log" || true
    build_failed=1
  fi
done <"$output/build/pids"
[ "$build_failed" -eq 0 ] || exit 1
echo "builds took $(($(date +%s) - start))s"

# RUNS
total=$(wc -l <"$jobs_file")
export COVERAGE_OUT=$output
seq 1 "$total" | xargs -P "$jobs" -I{} sh "$0" --one "$jobs_file" {} | tee "$output/runs.txt"
failed=0
while IFS=$separator read -r name build seed plusargs folder; do
  [ "$(cat "$folder/result" 2>/dev/null)" = PASS ] || failed=$((failed + 1))
done <"$jobs_file"
echo "$((total - failed)) passed, $failed failed"

# MERGE
find "$output/runs" -name coverage.dat -size +0 | sort >"$output/data.txt"
# shellcheck disable=SC2046
verilator_coverage --write "$output/merged.dat" $(cat "$output/data.txt") >"$output/merge.log" 2>&1
verilator_coverage --write-info "$output/merged.info" "$output/merged.dat" >>"$output/merge.log" 2>&1
verilator_coverage --annotate "$output/annotated" --annotate-min 1 "$output/merged.dat" \
  >>"$output/merge.log" 2>&1

# LINES AND BRANCHES
# Lines come from the lcov records, one per source line. Branches are the arms of every if,
# else, case item and ?: in the raw data, because the lcov records list plain statement blocks as
# branches too. A point seen in several builds is counted once, by file, line, column and arm.
ls rtl/jt_*.sv >"$output/rtl_files.txt"
summary_status=0
awk -v minimum="$minimum" -v uncovered="$output/uncovered.txt" '
  FILENAME ~ /rtl_files\.txt$/ { order[++files] = $0; next }
  FILENAME ~ /\.dat$/ {
    if ($0 !~ /^C \047/ || $0 !~ /\001t\002(branch|line)\001/) next
    count = $0
    sub(/^.*\047 /, "", count)
    n = split($0, part, "\001")
    delete field
    for (i = 2; i <= n; i++) {
      split(part[i], pair, "\002")
      field[pair[1]] = pair[2]
    }
    if (field["t"] == "line" && field["o"] == "block") next
    file = field["f"]
    sub(/^(.*\/)?rtl\//, "rtl/", file)
    if (file !~ /^rtl\/jt_[A-Za-z0-9_]+\.sv$/) next
    key = file SUBSEP field["l"] SUBSEP field["n"] SUBSEP field["o"]
    if (!(key in branch_hit)) { branch_hit[key] = 0; branches[file]++ }
    if (count + 0 > 0 && !branch_hit[key]) { branch_hit[key] = 1; branches_hit[file]++ }
    next
  }
  /^SF:/ {
    file = substr($0, 4)
    sub(/^(.*\/)?rtl\//, "rtl/", file)
    keep = file ~ /^rtl\/jt_[A-Za-z0-9_]+\.sv$/
    next
  }
  !keep { next }
  /^DA:/ {
    split(substr($0, 4), field, ",")
    key = file SUBSEP field[1]
    if (!(key in line_hit)) { line_hit[key] = 0; lines[file]++ }
    if (field[2] + 0 > 0 && !line_hit[key]) { line_hit[key] = 1; lines_hit[file]++ }
  }
  function percent(hit, all) { return all ? sprintf("%6.1f%%", 100 * hit / all) : "      -" }
  END {
    printf "%-22s %15s %8s %15s %8s\n", "file", "lines", "", "branches", ""
    for (i = 1; i <= files; i++) {
      file = order[i]
      printf "%-22s %7d / %5d %s %7d / %5d %s\n", file, lines_hit[file], lines[file],
        percent(lines_hit[file], lines[file]), branches_hit[file], branches[file],
        percent(branches_hit[file], branches[file])
      all_lines += lines[file]; all_lines_hit += lines_hit[file]
      all_branches += branches[file]; all_branches_hit += branches_hit[file]
    }
    printf "%-22s %7d / %5d %s %7d / %5d %s\n", "total", all_lines_hit, all_lines,
      percent(all_lines_hit, all_lines), all_branches_hit, all_branches,
      percent(all_branches_hit, all_branches)
    for (key in line_hit) if (!line_hit[key]) {
      split(key, part, SUBSEP)
      print part[1] ":" part[2] " line" | "sort -t: -k1,1 -k2n >" uncovered
    }
    for (key in branch_hit) if (!branch_hit[key]) {
      split(key, part, SUBSEP)
      print part[1] ":" part[2] " " part[4] " (column " part[3] ")" | "sort -t: -k1,1 -k2n >" uncovered
    }
    if (!all_lines || !all_branches) { print "no RTL coverage data"; exit 1 }
    bad = 0
    if (all_lines_hit * 100 < minimum * all_lines) {
      print "line coverage below " minimum "%"; bad = 1
    }
    if (all_branches_hit * 100 < minimum * all_branches) {
      print "branch coverage below " minimum "%"; bad = 1
    }
    exit bad
  }
' "$output/rtl_files.txt" "$output/merged.info" "$output/merged.dat" >"$output/summary.txt" ||
  summary_status=1
cat "$output/summary.txt"

# COVER POINTS
# Every covergroup bin and cover property of the plan must be hit at least once.
cover_status=0
awk '
  /^C / {
    text = $0
    sub(/^C \047/, "", text)
    count = text
    sub(/^.*\047 /, "", count)
    sub(/\047 [0-9]+$/, "", text)
    n = split(text, part, "\001")
    delete field
    for (i = 2; i <= n; i++) {
      split(part[i], pair, "\002")
      field[pair[1]] = pair[2]
    }
    if (field["t"] == "covergroup") {
      point = field["h"]
      sub(/^__vlAnonCG_/, "", point)
    } else if (field["t"] == "user" || field["page"] ~ /^v_user/) {
      point = "cover." field["o"]
    } else next
    # The same point of the small and 1k builds is counted once.
    group = point
    sub(/\.[^.]*$/, "", group)
    if (!(group in bins)) order[++groups] = group
    if (!(point in point_hit)) { point_hit[point] = 0; points[++all] = point; bins[group]++ }
    if (count + 0 > 0 && !point_hit[point]) { point_hit[point] = 1; hit[group]++ }
  }
  END {
    for (i = 1; i <= groups; i++)
      printf "%-40s %5d / %5d bins hit\n", order[i], hit[order[i]], bins[order[i]]
    for (i = 1; i <= all; i++) if (!point_hit[points[i]]) { print "not hit: " points[i]; missed++ }
    if (!groups) { print "no cover points in the coverage data"; exit 1 }
    exit missed > 0
  }
' "$output/merged.dat" >"$output/cover_points.txt" || cover_status=1
cat "$output/cover_points.txt"

echo "coverage took $(($(date +%s) - start))s in all"
[ "$failed" -eq 0 ] && [ "$summary_status" -eq 0 ] && [ "$cover_status" -eq 0 ]
