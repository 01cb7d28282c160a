#!/bin/sh
set -eu

timeout_seconds=${COVERAGE_TIMEOUT:-900}
waivers=dv/coverage/jt_coverage.vlt

# ONE RUN
# Arguments: the output folder, then one list entry (name, build, seed and plusargs).
if [ "${1:-}" = --one ]; then
  output=$2 name=$3 build=$4 seed=$5
  shift 5
  folder=$output/runs/${name}_$(echo "$build" | tr / -)_$seed
  mkdir -p "$folder"
  case $build in
    unit/*) binary=$output/build/unit-${build#unit/}/Vtb_${build#unit/} ;;
    *) binary=$output/build/$build/Vtb && set -- "+TEST=$name" "$@" ;;
  esac
  start=$(date +%s)
  status=0
  (cd "$folder" && exec timeout "$timeout_seconds" "$binary" "$@" "+verilator+seed+$seed" \
    +verilator+rand+reset+2 +verilator+coverage+file+coverage.dat) >"$folder/sim.log" 2>&1 ||
    status=$?

  # A run counts only with a clean exit, no error line, its own pass line and coverage data.
  note=
  if [ "$status" -eq 124 ]; then
    note="time-out after ${timeout_seconds}s"
  elif [ "$status" -ne 0 ]; then
    note="exit status $status"
  elif grep -q '%\(Error\|Fatal\)' "$folder/sim.log"; then
    note="error line in sim.log"
  elif [ "${build#unit/}" = "$build" ] && ! grep -q "^$name: PASSED" "$folder/sim.log"; then
    note="no pass line"
  elif [ ! -s "$folder/coverage.dat" ]; then
    note="no coverage data"
  fi
  printf '%s %-24s %-10s %4s %5ss  %s\n' "$([ -z "$note" ] && echo PASS || echo FAIL)" "$name" \
    "$build" "$seed" "$(($(date +%s) - start))" "$note"
  exit 0
fi

[ $# -eq 3 ] || { echo "usage: $0 LIST OUTPUT_FOLDER JOBS" >&2; exit 2; }
list=$1
jobs=$3
for tool in verilator verilator_coverage; do
  command -v $tool >/dev/null || { echo "$tool not found"; exit 1; }
done
rm -rf "$2"
mkdir -p "$2/build" "$2/runs"
output=$(cd "$2" && pwd)
start=$(date +%s)

# EXCLUSION REASONS
awk '/^[ \t]*coverage_off/ && previous !~ /^[ \t]*\/\/.*[A-Za-z]/ { bad = 1
    print FILENAME ":" NR ": exclusion without a reason on the line above" }
  { previous = $0 }
  END { exit bad }' "$waivers"

# RUN SELECTION
# The full build is left out for its run time. Known failures are left out because a failing run
# proves nothing about the lines it reached.
awk -v skipped="$output/skipped.txt" -v selected="$output/jobs.txt" '
  {
    entry = $0
    known = ""
    if (index(entry, "#")) {
      known = substr(entry, index(entry, "#") + 1)
      entry = substr(entry, 1, index(entry, "#") - 1)
      if (!sub(/^[ \t]*known-fail:[ \t]*/, "", known)) known = ""
    }
    count = split(entry, field, " ")
    what = field[1] " " field[2] " " field[3]
    if (count == 0) next
    if (count < 3) { print FILENAME ":" NR ": expected name build seed [plusargs]"; bad = 1 }
    else if (field[2] !~ /^(small|1k|unit\/[A-Za-z0-9_]+)$/)
      print "skipped " what ": not run on the " field[2] " build" > skipped
    else if (known != "") print "skipped " what ": known failure, " known > skipped
    else {
      for (i = 4; i <= count; i++) what = what " " field[i]
      print what > selected
    }
  }
  END { exit bad }' "$list"
touch "$output/skipped.txt" "$output/jobs.txt"
cat "$output/skipped.txt"
[ -s "$output/jobs.txt" ] || { echo "no run selected from $list"; exit 1; }

# BUILDS
builds=
for build in $(cut -d' ' -f2 "$output/jobs.txt" | sort -u); do
  folder=$output/build/$(echo "$build" | tr / -)
  case $build in
    small | 1k)
      params=$PARAMS_small
      [ "$build" = small ] || params=$PARAMS_1k
      # shellcheck disable=SC2086
      set -- --top-module tb $params -F rtl/jt_sim.f -F "$TB_LIST" dv/tb/jt_regs_dpi.c \
        -CFLAGS "-I$(pwd)/sw" dv/coverage/jt_cover_points.sv
      ;;
    # Unit file lists are rewritten relative to the repository, so that an RTL file has one
    # name in every build and its points merge with those of the top level.
    unit/*)
      grep -v '^[[:space:]]*\(//.*\)\{0,1\}$' "dv/$build/files.f" | while read -r entry; do
        case $entry in
          [-+]*) echo "$entry" ;;
          *) realpath -m --relative-to=. "dv/$build/$entry" ;;
        esac
      done >"$folder.f"
      set -- --top-module "tb_${build#unit/}" -f "$folder.f"
      ;;
  esac
  verilator --binary --timing --assert --coverage-line --coverage-user --x-assign unique \
    --x-initial unique -Wno-fatal -j "$jobs" -Mdir "$folder" "$waivers" "$@" >"$folder.log" 2>&1 &
  builds="$builds $!:$build"
done
build_failed=0
for entry in $builds; do
  log=$output/build/$(echo "${entry#*:}" | tr / -).log
  wait "${entry%%:*}" && continue
  echo "BUILD ${entry#*:} failed, see $log"
  grep -m 5 '%Error' "$log" || true
  build_failed=1
done
[ "$build_failed" -eq 0 ]
echo "builds took $(($(date +%s) - start))s"

# RUNS
xargs -L 1 -P "$jobs" sh "$0" --one "$output" <"$output/jobs.txt" | tee "$output/runs.txt"
total=$(wc -l <"$output/jobs.txt")
passed=$(grep -c '^PASS ' "$output/runs.txt" || true)
echo "$passed passed, $((total - passed)) failed"

# MERGE
# shellcheck disable=SC2046
{
  verilator_coverage --write "$output/merged.dat" \
    $(find "$output/runs" -name coverage.dat -size +0 | sort) &&
    verilator_coverage --write-info "$output/merged.info" "$output/merged.dat" &&
    verilator_coverage --annotate "$output/annotated" --annotate-min 1 "$output/merged.dat"
} >"$output/merge.log" 2>&1 || { echo "verilator_coverage failed, see merge.log"; exit 1; }

# REPORTS
# Lines come from the lcov records, one per source line. Branches are the arms of every if,
# else, case item and ?: in the raw data, because the lcov records list plain statement blocks as
# branches too. A point seen in several builds is counted once, by file, line, column and arm,
# and a cover point once by name. A record of any other form fails the target.
cover_points=dv/coverage/jt_cover_points.sv
report_status=0
awk -v minimum="${COVERAGE_MIN:?}" -v output="$output" -v rtl_files="$(echo rtl/jt_*.sv)" \
  -v declared="$(grep -c 'cover property' $cover_points)" \
  -v properties="$(sed -n 's/^[[:space:]]*\(cover_[A-Za-z0-9_]*\)[[:space:]]*:.*$/\1/p' $cover_points)" '
  function unparsed() { print "unparsed line " FNR " of " FILENAME ": " $0; bad = 1 }
  function rtl_name(path) {
    sub(/^(.*\/)?rtl\//, "rtl/", path)
    return path ~ /^rtl\/jt_[A-Za-z0-9_]+\.sv$/ ? path : ""
  }
  function percent(hit, all) { return all ? sprintf("%6.1f%%", 100 * hit / all) : "      -" }
  function row(label, lines_hit, lines, branches_hit, branches) {
    printf "%-22s %7d / %5d %s %7d / %5d %s\n", label, lines_hit, lines,
      percent(lines_hit, lines), branches_hit, branches, percent(branches_hit, branches)
  }

  FILENAME ~ /\.info$/ {
    if ($0 ~ /^SF:./) file = rtl_name(substr($0, 4))
    else if ($0 ~ /^DA:[0-9]+,[0-9]+$/) {
      split(substr($0, 4), field, ",")
      key = file SUBSEP field[1]
      if (file != "" && !(key in line_hit)) { line_hit[key] = 0; lines[file]++ }
      if (file != "" && field[2] + 0 > 0 && !line_hit[key]) { line_hit[key] = 1; lines_hit[file]++ }
    } else if ($0 !~ /^(TN:.*|BRDA:[0-9]+,[0-9]+,[^,]+,[0-9]+|BR[FH]:[0-9]+|end_of_record)$/)
      unparsed()
    next
  }
  FNR == 1 && $0 == "# SystemC::Coverage-3" { next }
  $0 !~ /^C \047[^\047]+\047 [0-9]+$/ { unparsed(); next }
  {
    count = $0
    sub(/^.*\047 /, "", count)
    delete field
    n = split(substr($0, 4, length($0) - length(count) - 5), part, "\001")
    for (i = 2; i <= n; i++) { split(part[i], pair, "\002"); field[pair[1]] = pair[2] }
  }
  field["t"] == "line" || field["t"] == "branch" {
    if (field["f"] == "" || field["l"] !~ /^[0-9]+$/ || field["o"] == "") { unparsed(); next }
    file = rtl_name(field["f"])
    if (file == "" || field["t"] == "line" && field["o"] == "block") next
    key = file SUBSEP field["l"] SUBSEP field["n"] SUBSEP field["o"]
    if (!(key in branch_hit)) { branch_hit[key] = 0; branches[file]++ }
    if (count + 0 > 0 && !branch_hit[key]) { branch_hit[key] = 1; branches_hit[file]++ }
    next
  }
  field["t"] == "covergroup" || field["t"] == "user" {
    point = (field["t"] == "user") ? "cover." field["o"] : field["h"]
    sub(/^__vlAnonCG_/, "", point)
    if (point !~ /^[A-Za-z0-9_]+\.[^.]/) { unparsed(); next }
    group = point
    sub(/\.[^.]*$/, "", group)
    if (!(group in bins)) order[++groups] = group
    if (!(point in point_hit)) { point_hit[point] = 0; points[++all] = point; bins[group]++ }
    if (count + 0 > 0 && !point_hit[point]) { point_hit[point] = 1; hit[group]++ }
    next
  }
  { unparsed() }

  END {
    # LINES AND BRANCHES
    printf "%-22s %15s %8s %15s %8s\n", "file", "lines", "", "branches", ""
    files = split(rtl_files, name, " ")
    for (i = 1; i <= files; i++) {
      file = name[i]
      row(file, lines_hit[file], lines[file], branches_hit[file], branches[file])
      all_lines += lines[file]; all_lines_hit += lines_hit[file]
      all_branches += branches[file]; all_branches_hit += branches_hit[file]
    }
    row("total", all_lines_hit, all_lines, all_branches_hit, all_branches)
    uncovered = "sort -t: -k1,1 -k2n >" output "/uncovered.txt"
    for (key in line_hit) if (!line_hit[key]) {
      split(key, part, SUBSEP)
      print part[1] ":" part[2] " line" | uncovered
    }
    for (key in branch_hit) if (!branch_hit[key]) {
      split(key, part, SUBSEP)
      print part[1] ":" part[2] " " part[4] " (column " part[3] ")" | uncovered
    }
    close(uncovered)
    if (!all_lines || !all_branches) { print "no RTL line or branch data"; bad = 1 }
    if (all_lines_hit * 100 < minimum * all_lines) { print "line coverage below " minimum "%"; bad = 1 }
    if (all_branches_hit * 100 < minimum * all_branches) {
      print "branch coverage below " minimum "%"
      bad = 1
    }

    # COVER POINTS
    cover = output "/cover_points.txt"
    printf "" > cover
    for (i = 1; i <= groups; i++) {
      printf "%-40s %5d / %5d bins hit\n", order[i], hit[order[i]], bins[order[i]] > cover
      covergroup += (order[i] ~ /^packet_cg\./)
    }
    for (i = 1; i <= all; i++) if (!point_hit[points[i]]) { print "not hit: " points[i] > cover; bad = 1 }
    if (!covergroup) { print "no packet_cg bins in the data" > cover; bad = 1 }
    if (split(properties, name, "\n") != declared || !declared) {
      print "cannot read the cover property names of jt_cover_points.sv" > cover
      bad = 1
    }
    for (i = 1; i <= declared; i++) if (!(("cover." name[i]) in point_hit)) {
      print "not in the data: cover." name[i] > cover
      bad = 1
    }
    exit bad
  }
' "$output/merged.info" "$output/merged.dat" >"$output/summary.txt" || report_status=1
cat "$output/summary.txt" "$output/cover_points.txt"

echo "coverage took $(($(date +%s) - start))s in all"
[ "$passed" -eq "$total" ] && [ "$report_status" -eq 0 ]
