#!/bin/sh
set -eu

timeout_seconds=${COVERAGE_TIMEOUT:-900}

# ONE RUN
# Arguments: the output folder, then one list entry (name, build, seed and plusargs).
if [ "${1:-}" = --one ]; then
  output=$2 name=$3 build=$4 seed=$5
  shift 5
  folder=$output/runs/${name}_$(echo "$build" | tr / -)_$seed
  mkdir -p "$folder"
  case $build in
    unit/*) binary=$output/build/unit-${build#unit/}/Vtb_${build#unit/} ;;
    shp_*) binary=$output/build/$build/Vtb_shp && set -- "+TEST=$name" "$@" ;;
    acl_*) binary=$output/build/$build/Vtb_acl && set -- "+TEST=$name" "$@" ;;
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
  printf '%s %-24s %-16s %6s %5ss  %s\n' "$([ -z "$note" ] && echo PASS || echo FAIL)" "$name" \
    "$build" "$seed" "$(($(date +%s) - start))" "$note"
  exit 0
fi

# ONE BUILD
# Arguments: the output folder, the exclusion file, the number of compile units and the build
# name. The compiler runs under make without -j, so that it shares the job slots of the calling
# make.
if [ "${1:-}" = --build ]; then
  output=$2 waivers=$3 jobs=$4 build=$5
  folder=$output/build/$(echo "$build" | tr / -)
  start=$(date +%s)
  # A run of the top level took about 40% less time at -O2 than at the default -Os.
  optimize="OPT_FAST=-O2 OPT_GLOBAL=-O2"
  case $build in
    small | 1k)
      top=tb
      params=$PARAMS_small
      [ "$build" = small ] || params=$PARAMS_1k
      # shellcheck disable=SC2086
      set -- $params -F rtl/jt_sim.f -F "$TB_LIST" dv/tb/jt_regs_dpi.c -CFLAGS "-I$(pwd)/sw" \
        dv/coverage/jt_cover_points.sv
      ;;
    shp_small | shp_1k)
      top=tb_shp
      params=$PARAMS_shp_small
      [ "$build" = shp_small ] || params=$PARAMS_shp_1k
      # shellcheck disable=SC2086
      set -- $params -F rtl/shaper/jt_shp_sim.f -F "$SHP_TB_LIST"
      ;;
    acl_small | acl_reduced)
      top=tb_acl
      params=$PARAMS_acl_small
      [ "$build" = acl_small ] || params=$PARAMS_acl_reduced
      # shellcheck disable=SC2086
      set -- $params -F rtl/acl/jt_acl_sim.f -F "$ACL_TB_LIST"
      ;;
    # Unit file lists are rewritten relative to the repository, so that an RTL file has one
    # name in every build and its points merge with those of the top level.
    unit/*)
      top=tb_${build#unit/}
      grep -v '^[[:space:]]*\(//.*\)\{0,1\}$' "dv/$build/files.f" | while read -r entry; do
        case $entry in
          [-+]*) echo "$entry" ;;
          *) realpath -m --relative-to=. "dv/$build/$entry" ;;
        esac
      done >"$folder.f"
      # An initial block of the calendar bench becomes one function of about 50,000 lines,
      # which the compiler had not finished after 15 minutes at -Os, so unit builds are not
      # optimized.
      optimize="OPT_FAST=-O0 OPT_SLOW=-O0"
      set -- -f "$folder.f"
      ;;
  esac
  # shellcheck disable=SC2086
  if ! { verilator --main --exe --timing --assert --coverage-line --coverage-user --x-assign unique \
    --x-initial unique -Wno-fatal --output-groups "$jobs" --top-module "$top" -Mdir "$folder" \
    "$waivers" "$@" && make -C "$folder" -f "V$top.mk" $optimize; } >"$folder.log" 2>&1; then
    echo "BUILD $build failed, see $folder.log"
    grep -m 5 '%Error' "$folder.log" || true
    exit 1
  fi
  echo "build $build took $(($(date +%s) - start))s"
  exit 0
fi

[ $# -eq 4 ] || { echo "usage: $0 policer|shaper|acl LIST OUTPUT_FOLDER JOBS" >&2; exit 2; }
block=$1
list=$2
jobs=$4
case $block in
  policer)
    builds_run='small|1k'
    long_runs='^[^ ]* (1k|unit/[^ ]*) '
    rtl_pattern='rtl/jt_[A-Za-z0-9_]+[.]sv'
    rtl_files=$(echo rtl/jt_*.sv)
    waivers=dv/coverage/jt_coverage.vlt
    skips=/dev/null
    cover_files=dv/coverage/jt_cover_points.sv
    groups=packet_cg
    misses=/dev/null
    ;;
  shaper)
    builds_run='shp_small|shp_1k'
    long_runs='^[^ ]* (shp_1k|unit/[^ ]*) '
    rtl_pattern='rtl/shaper/jt_shp_[A-Za-z0-9_]+[.]sv'
    rtl_files=$(echo rtl/shaper/jt_shp_*.sv)
    waivers=dv/coverage/jt_coverage.vlt
    skips=dv/coverage/jt_shp_skip.list
    cover_files=$(echo rtl/shaper/bind/*.sv)
    groups='held_cg commit_cg pause_cg backlog_cg'
    misses=dv/coverage/jt_shp_misses.list
    ;;
  acl)
    builds_run='acl_small|acl_reduced'
    # The edits of the reduced build run longest, then the other edit runs and the unit benches.
    long_runs='^(edit_random|row_reuse) acl_reduced [0-9]
^(edit_[a-z]+|swap_spill|row_reuse) |^[^ ]* unit/'
    rtl_pattern='rtl/acl/jt_acl_[A-Za-z0-9_]+[.]sv'
    rtl_files=$(echo rtl/acl/jt_acl_*.sv)
    waivers=dv/coverage/jt_coverage.vlt
    skips=dv/coverage/jt_acl_skip.list
    cover_files=$(echo rtl/acl/bind/*.sv)
    groups='walk_cg gather_cg match_cg command_cg meeting_cg hold_cg'
    misses=dv/coverage/jt_acl_misses.list
    ;;
  *) echo "unknown block $block" >&2; exit 2 ;;
esac
for tool in verilator verilator_coverage; do
  command -v $tool >/dev/null || { echo "$tool not found"; exit 1; }
done
rm -rf "$3"
mkdir -p "$3/build" "$3/runs"
output=$(cd "$3" && pwd)
start=$(date +%s)

# EXCLUSION REASONS
awk '/^[ \t]*coverage_off/ && previous !~ /^[ \t]*\/\/.*[A-Za-z]/ { bad = 1
    print FILENAME ":" NR ": exclusion without a reason on the line above" }
  { previous = $0 }
  END { exit bad }' "$waivers"

# RUN SELECTION
# An entry is skipped when a line of the skip list matches its name, build and seed, with that
# line's reason. A * in a name or build matches any text, and a seed may be a range (1-15).
# Known failures are left out because a failing run proves nothing about the lines it reached.
awk -v skipped="$output/skipped.txt" -v selected="$output/jobs.txt" -v builds="^($builds_run|unit/[A-Za-z0-9_]+)\$" '
  function matches(pattern, value) {
    gsub(/\*/, ".*", pattern)
    return value ~ ("^" pattern "$")
  }
  function in_range(pattern, value) {
    if (pattern == "*") return 1
    if (pattern !~ /^[0-9]+-[0-9]+$/) return pattern == value
    split(pattern, limit, "-")
    return value + 0 >= limit[1] + 0 && value + 0 <= limit[2] + 0
  }
  FILENAME == ARGV[1] {
    sub(/#.*/, "")
    if (NF == 0) next
    if (NF < 4) { print FILENAME ":" FNR ": expected name build seed reason"; bad = 1; next }
    rules++
    rule_name[rules] = $1; rule_build[rules] = $2; rule_seed[rules] = $3
    reason = $0
    sub(/^[ \t]*[^ \t]+[ \t]+[^ \t]+[ \t]+[^ \t]+[ \t]+/, "", reason)
    rule_reason[rules] = reason
    next
  }
  {
    entry = $0
    known = ""
    if (index(entry, "#")) {
      known = substr(entry, index(entry, "#") + 1)
      entry = substr(entry, 1, index(entry, "#") - 1)
      if (!sub(/^[ \t]*known-fail:[ \t]*/, "", known)) known = ""
    }
    count = split(entry, field, " ")
    if (count == 0) next
    what = field[1] " " field[2] " " field[3]
    if (count < 3) { print FILENAME ":" FNR ": expected name build seed [plusargs]"; bad = 1; next }
    reason = ""
    for (i = 1; i <= rules && reason == ""; i++)
      if (matches(rule_name[i], field[1]) && matches(rule_build[i], field[2]) &&
          in_range(rule_seed[i], field[3])) reason = rule_reason[i]
    if (reason == "" && field[2] !~ builds) reason = "not run on the " field[2] " build"
    if (reason == "" && known != "") reason = "known failure, " known
    if (reason != "") { print "skipped " what ": " reason > skipped; next }
    for (i = 4; i <= count; i++) what = what " " field[i]
    print what > selected
  }
  END { exit bad }' "$skips" "$list"
touch "$output/skipped.txt" "$output/jobs.txt"

# The longest runs start first, in the order of the block's patterns, and the rest keep the
# order of the list.
awk -v patterns="$long_runs" '
  BEGIN { count = split(patterns, pattern, "\n") }
  {
    rank = count + 1
    for (i = count; i >= 1; i--) if ($0 ~ pattern[i]) rank = i
    print rank "\t" $0
  }' "$output/jobs.txt" | sort -s -n -k1,1 | cut -f2- >"$output/order.txt"
mv "$output/order.txt" "$output/jobs.txt"
cat "$output/skipped.txt"
[ -s "$output/jobs.txt" ] || { echo "no run selected from $list"; exit 1; }

# BUILDS AND RUNS
# Builds and runs go through make, so that under a calling make -j they share its job slots,
# and the runs of a build start as soon as it is built. Only a job server on a named pipe is
# joined, because one on file descriptors skips plain recipes.
jobs_option=-j$jobs
case " ${MAKEFLAGS:-} " in
  *" --jobserver-auth=fifo:"*) jobs_option= ;;
esac
awk -v script="$0" -v output="$output" -v waivers="$waivers" -v jobs="$jobs" '
  !($2 in built) {
    built[$2] = ++builds
    rules = rules "build" builds ":\n\t+@sh " script " --build " output " " waivers " " jobs " " $2 "\n"
  }
  {
    all = all " run" NR
    rules = rules "run" NR ": build" built[$2] "\n\t@sh " script " --one " output " " $0 "\n"
  }
  END { printf ".PHONY: all%s\nall:%s\n%s", all, all, rules }
' "$output/jobs.txt" | make -k -s --no-print-directory $jobs_option -f - all | tee "$output/runs.txt"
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
# and a cover point once by name. A cover property is named by its file and label, because the
# ACL's checkers reuse labels. A record of any other form fails the target.
# shellcheck disable=SC2086
properties=$(awk '
  /cover property/ {
    checker = FILENAME
    sub(/^.*\//, "", checker)
    sub(/[.]sv$/, "", checker)
    print (label != "" ? checker "." label : "unnamed " FILENAME ":" FNR)
    label = ""
    next
  }
  { label = "" }
  /^[ \t]*[A-Za-z_][A-Za-z0-9_]*[ \t]*:[ \t]*$/ { label = $1; sub(/:$/, "", label) }
' $cover_files)
report_status=0
awk -v minimum="${COVERAGE_MIN:?}" -v output="$output" -v rtl_files="$rtl_files" \
  -v rtl_pattern="^$rtl_pattern\$" -v properties="$properties" -v groups="$groups" -v misses="$misses" '
  function unparsed() { print "unparsed line " FNR " of " FILENAME ": " $0; bad = 1 }

  # Known misses: a point that no run reaches, with its reason. It is reported, and fails nothing.
  BEGIN {
    while ((getline entry < misses) > 0) {
      if (entry ~ /^[ \t]*(#|$)/) continue
      point = entry
      sub(/[ \t].*$/, "", point)
      reason = entry
      sub(/^[^ \t]+[ \t]*/, "", reason)
      if (reason == "") { print misses ": known miss without a reason: " point; bad = 1 }
      known_miss[point] = reason
    }
    close(misses)
  }
  function rtl_name(path) {
    sub(/^(.*\/)?rtl\//, "rtl/", path)
    return path ~ rtl_pattern ? path : ""
  }
  function percent(hit, all) { return all ? sprintf("%6.1f%%", 100 * hit / all) : "      -" }
  function row(label, lines_hit, lines, branches_hit, branches) {
    printf "%-30s %7d / %5d %s %7d / %5d %s\n", label, lines_hit, lines,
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
    checker = field["f"]
    sub(/^.*\//, "", checker)
    sub(/[.]sv$/, "", checker)
    point = (field["t"] == "user") ? "cover." checker "." field["o"] : field["h"]
    sub(/^__vlAnonCG_/, "", point)
    if (point !~ /^[A-Za-z0-9_]+\.[^.]/) { unparsed(); next }
    group = point
    sub(/\.[^.]*$/, "", group)
    if (!(group in bins)) order[++all_groups] = group
    if (!(point in point_hit)) { point_hit[point] = 0; points[++all] = point; bins[group]++ }
    if (count + 0 > 0 && !point_hit[point]) { point_hit[point] = 1; hit[group]++ }
    next
  }
  { unparsed() }

  END {
    # LINES AND BRANCHES
    printf "%-30s %15s %8s %15s %8s\n", "file", "lines", "", "branches", ""
    files = split(rtl_files, name, " ")
    for (i = 1; i <= files; i++) {
      file = name[i]
      row(file, lines_hit[file], lines[file], branches_hit[file], branches[file])
      all_lines += lines[file]; all_lines_hit += lines_hit[file]
      all_branches += branches[file]; all_branches_hit += branches_hit[file]
    }
    row("total", all_lines_hit, all_lines, all_branches_hit, all_branches)
    uncovered = "sort -t: -k1,1 -k2n >" output "/uncovered.txt"
    printf "" >(output "/uncovered.txt")
    close(output "/uncovered.txt")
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
    for (i = 1; i <= all_groups; i++)
      printf "%-40s %5d / %5d bins hit\n", order[i], hit[order[i]], bins[order[i]] > cover
    for (i = 1; i <= all; i++) {
      if (point_hit[points[i]] && points[i] in known_miss)
        print "hit, but listed as a known miss: " points[i] > cover
      else if (!point_hit[points[i]] && points[i] in known_miss)
        print "not hit, known miss: " points[i] ": " known_miss[points[i]] > cover
      else if (!point_hit[points[i]]) { print "not hit: " points[i] > cover; bad = 1 }
    }
    for (point in known_miss) if (!(point in point_hit)) {
      print "known miss not in the data: " point > cover
      bad = 1
    }
    required = split(groups, name, " ")
    for (i = 1; i <= required; i++) {
      found = 0
      for (j = 1; j <= all_groups; j++) if (index(order[j], name[i] ".") == 1) found = 1
      if (!found) { print "no " name[i] " bins in the data" > cover; bad = 1 }
    }
    declared = split(properties, name, "\n")
    if (!declared) { print "no cover property declared" > cover; bad = 1 }
    for (i = 1; i <= declared; i++) {
      if (name[i] ~ /^unnamed /) { print "cover property without a label: " substr(name[i], 9) > cover; bad = 1 }
      else if (!(("cover." name[i]) in point_hit)) { print "not in the data: cover." name[i] > cover; bad = 1 }
    }
    exit bad
  }
' "$output/merged.info" "$output/merged.dat" >"$output/summary.txt" || report_status=1
cat "$output/summary.txt" "$output/cover_points.txt"

echo "coverage took $(($(date +%s) - start))s in all"
[ "$passed" -eq "$total" ] && [ "$report_status" -eq 0 ]
