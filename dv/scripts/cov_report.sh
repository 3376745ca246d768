#!/usr/bin/env bash
# Usage: cov_report.sh ROOT COVERAGE_DIR [rfc|mc]
# Merges the data files of the last make test (rfc, the frame store) or make test-mc (mc, the
# engine), reports line and branch coverage of that block's files in rtl/ and the covergroup
# bins, and fails below the thresholds or on any missing or unreadable input.
set -euo pipefail

root=${1:?usage: cov_report.sh ROOT COVERAGE_DIR [rfc|mc]}
data_dir=${2:?coverage folder}
scope=${3:-rfc}
exclusions=$root/dv/cov_exclusions.tsv
line_target=90
branch_target=90

fail() {
  echo "coverage ($scope): $*" >&2
  exit 1
}

case $scope in
  rfc)
    cov=$data_dir
    covergroups=$root/dv/env/pdl_coverage.svh
    summary_mode=points
    ;;
  mc)
    cov=$data_dir/mc
    covergroups=$root/dv/mc/env/pdl_mc_coverage.svh
    summary_mode=bins
    ;;
  *) fail "unknown scope $scope" ;;
esac

command -v verilator_coverage >/dev/null || fail "verilator_coverage not found"
[ -s "$exclusions" ] || fail "$exclusions missing or empty"
mkdir -p "$cov"

# EXPECTED DATA FILES
expected=$cov/expected.list
: >"$expected"
lists() {
  [ -s "$1" ] || fail "test list $1 missing or empty"
  grep -hv '^[[:space:]]*\(#\|$\)' "$1" || true
}

# The lines of a top-level list that CI runs, those not marked long after the status
ci_lines() {
  [ -s "$1" ] || fail "test list $1 missing or empty"
  awk '$1 ~ /^#/ || NF == 0 { next }
    NF >= 6 && $6 != "long" { print "unknown mark " $6 " in " FILENAME > "/dev/stderr"; bad = 1 }
    NF < 6 || $6 != "long"
    END { exit bad }' "$1" || fail "unreadable line in $1"
}

if [ "$scope" = rfc ]; then
  for list in "$root"/dv/tests/*_tests.list; do
    ci_lines "$list" | while read -r build test seed _; do
      echo "$cov/top/$build/$test.$seed.dat"
    done
  done >>"$expected"
  lists "$root/dv/unit/rc/tests.list" | while read -r name build _; do
    echo "$cov/rc/$name.$build.dat"
  done >>"$expected"
  lists "$root/dv/unit/loc/tests.list" | while read -r name _; do
    echo "$cov/loc/$name.dat"
  done >>"$expected"
  printf '%s\n' "$cov/loc/rate.small.dat" "$cov/loc/rate.large.dat" >>"$expected"
  lists "$root/dv/unit/pack/tests.list" | while read -r build test seed _; do
    echo "$cov/pack/$build-$test-$seed.dat"
  done >>"$expected"
  printf '%s\n' "$cov/regs/small.dat" "$cov/regs/large.dat" >>"$expected"
else
  for list in "$root"/dv/mc/tests/*.list; do
    ci_lines "$list" | while read -r build test seed _; do
      echo "$cov/top/$build/$test.$seed.dat"
    done
  done >>"$expected"
  lists "$root/dv/mc/unit/fetch/tests.list" | while read -r build mode seed _; do
    echo "$cov/fetch/b$build.$mode.$seed.dat"
  done >>"$expected"
  # Named as dv/mc/Makefile names them, from the arguments of the line
  lists "$root/dv/mc/unit/filt/tests.list" | while read -r build name args; do
    echo "$cov/filt/$build.$name.$(echo $args | tr ' +=' '_..').dat"
  done >>"$expected"
fi
[ -s "$expected" ] || fail "the test lists name no run"

# A data file older than the RTL is stale and counts as missing
newest=$(ls -t "$root"/rtl/*.sv | head -1)
missing=0
while read -r data; do
  if [ ! -s "$data" ]; then
    echo "coverage ($scope): missing data file $data" >&2
    missing=$((missing + 1))
  elif [ "$data" -ot "$newest" ]; then
    echo "coverage ($scope): data file $data is older than $newest" >&2
    missing=$((missing + 1))
  fi
done <"$expected"
run_target="make test"
[ "$scope" = mc ] && run_target="make test-mc"
[ "$missing" -eq 0 ] ||
  fail "$missing of $(wc -l <"$expected") data files missing or stale (run $run_target)"

# MERGE
merged=$cov/merged.dat
rm -f "$merged"
mapfile -t data_files <"$expected"
verilator_coverage --write "$merged" "${data_files[@]}" >"$cov/merge.log" 2>&1 ||
  fail "verilator_coverage --write failed (see $cov/merge.log)"
[ -s "$merged" ] || fail "merged data file $merged is empty"

# LINES AND BRANCHES
# A point is keyed by file, line, column, type and kind, so every instance and parameter set of
# a module shares it, and it counts as hit when any of them hit it in any run. Lines come from the source-line sets of the line points, and a line is hit
# when every line point that lists it was hit. Branches are the arm points.
report=$cov/code.txt
LC_ALL=C awk -F'\t' -v root="$root" -v scope="$scope" -v line_target="$line_target" \
  -v branch_target="$branch_target" -v missed_file="$cov/missed.txt" '
  function field(key, name,    start, rest) {
    start = index(key, "\001" name "\002")
    if (start == 0) return ""
    rest = substr(key, start + length(name) + 2)
    sub(/\001.*/, "", rest)
    return rest
  }
  # The engine is rtl/pdl_mc.sv and rtl/pdl_mc_*.sv, and the frame store every other file
  function in_scope(file,    engine) {
    engine = file ~ /^rtl\/pdl_mc(_[a-z0-9_]+)?\.sv$/
    return scope == "mc" ? engine : !engine
  }
  function source_line(file, line,    text, count, path) {
    path = root "/" file
    if (!(path in loaded)) {
      loaded[path] = 1
      count = 0
      while ((getline text < path) > 0) source[path, ++count] = text
      close(path)
      if (count == 0) { print "coverage: cannot read " path > "/dev/stderr"; bad++ }
    }
    return source[path, line]
  }
  FNR == NR {
    if ($0 ~ /^#/ || $0 ~ /^[[:space:]]*$/) next
    if (NF != 4 || $2 !~ /^(all|block|if|else|elsif|case|cond_then|cond_else)$/ || $4 == "") {
      print "coverage: unreadable exclusion line " FNR ": " $0 > "/dev/stderr"; bad++; next
    }
    if (!in_scope($1)) next
    exclusion_count++
    ex_file[exclusion_count] = $1; ex_kind[exclusion_count] = $2; ex_text[exclusion_count] = $3
    next
  }
  /^#/ { next }
  /^C / {
    key = $0
    sub(/^C \047/, "", key)
    count = key
    sub(/.*\047 /, "", count)
    sub(/\047 [0-9]+$/, "", key)
    if (count !~ /^[0-9]+$/) { print "coverage: unparsed data line " NR > "/dev/stderr"; bad++; next }
    page = field(key, "page")
    if (page ~ /^v_covergroup/ || page ~ /^v_user/) next
    if (page !~ /^v_(line|branch)\//) { print "coverage: unknown point page " page > "/dev/stderr"; bad++; next }
    file = field(key, "f")
    if (file ~ /\/rtl\//) sub(/.*\/rtl\//, "rtl/", file)
    if (file !~ /^rtl\// || !in_scope(file)) { foreign++; next }
    kind = field(key, "o")
    line = field(key, "l")
    lines = field(key, "S")
    if (line == "" || kind == "") { print "coverage: point without line or kind, data line " NR > "/dev/stderr"; bad++; next }
    sub(/\/.*/, "", page)
    point = file SUBSEP line SUBSEP field(key, "n") SUBSEP page SUBSEP kind
    if (!(point in hits)) {
      points++
      point_file[point] = file; point_line[point] = line; point_kind[point] = kind
      point_page[point] = page; point_lines[point] = lines
    }
    hits[point] += count
    next
  }
  { print "coverage: unparsed data line " NR ": " substr($0, 1, 60) > "/dev/stderr"; bad++ }
  END {
    if (points == 0) { print "coverage: no points of the block in rtl/ in the merged data" > "/dev/stderr"; exit 1 }

    # Exclusions: each names a file, a point kind (or all) and a text that must occur on
    # exactly one line of the file, and removes the points of that kind that start on the line
    for (e = 1; e <= exclusion_count; e++) {
      path = root "/" ex_file[e]
      source_line(ex_file[e], 1)
      found = 0
      for (n = 1; (path, n) in source; n++)
        if (index(source[path, n], ex_text[e]) > 0) { found++; ex_line[e] = n }
      if (found != 1) {
        printf "coverage: exclusion %d (%s: %s) matches %d lines, not one\n", e, ex_file[e],
               ex_text[e], found > "/dev/stderr"
        bad++
      }
      used[e] = 0
    }
    for (point in hits) {
      for (e = 1; e <= exclusion_count; e++) {
        if (ex_file[e] != point_file[point] || ex_line[e] != point_line[point]) continue
        if (ex_kind[e] != "all" && ex_kind[e] != point_kind[point]) continue
        if (!(point in excluded)) excluded_count++
        excluded[point] = 1
        used[e]++
      }
    }
    for (e = 1; e <= exclusion_count; e++)
      if (used[e] == 0 && ex_line[e] != "") {
        printf "coverage: exclusion %d (%s line %d) matches no point\n", e, ex_file[e],
               ex_line[e] > "/dev/stderr"
        bad++
      }

    # Lines, from the source-line sets of the line points
    for (point in hits) {
      if (point_page[point] !~ /^v_line/ || (point in excluded)) continue
      m = split(point_lines[point], ranges, ",")
      if (m == 0) { ranges[1] = point_line[point]; m = 1 }
      for (r = 1; r <= m; r++) {
        if (split(ranges[r], bounds, "-") == 1) bounds[2] = bounds[1]
        for (n = bounds[1] + 0; n <= bounds[2] + 0; n++) {
          where = point_file[point] SUBSEP n
          if (!(where in line_hit)) line_hit[where] = 1
          if (hits[point] == 0) line_hit[where] = 0
        }
      }
    }
    for (where in line_hit) {
      split(where, part, SUBSEP)
      file_lines[part[1]]++; all_lines++
      if (line_hit[where]) { file_lines_hit[part[1]]++; all_lines_hit++ }
      else missed_line[part[1], part[2]] = 1
      files[part[1]] = 1
    }

    # Branches, the arms of if, case and conditional operators
    for (point in hits) {
      if (point_kind[point] == "block" || (point in excluded)) continue
      file = point_file[point]
      file_branches[file]++; all_branches++; files[file] = 1
      if (hits[point] > 0) { file_branches_hit[file]++; all_branches_hit++ }
      else missed_branch[file, point_line[point], point_kind[point]]++
    }

    printf "%-24s %15s %17s\n", "file", "lines", "branches"
    n = 0
    for (file in files) order[++n] = file
    for (i = 2; i <= n; i++) {
      value = order[i]
      for (j = i - 1; j >= 1 && order[j] > value; j--) order[j + 1] = order[j]
      order[j + 1] = value
    }
    for (i = 1; i <= n; i++) {
      file = order[i]
      name = file; sub(/^rtl\//, "", name)
      printf "%-24s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%\n", name, file_lines_hit[file],
             file_lines[file], file_lines[file] ? 100.0 * file_lines_hit[file] / file_lines[file] : 100,
             file_branches_hit[file], file_branches[file],
             file_branches[file] ? 100.0 * file_branches_hit[file] / file_branches[file] : 100
    }
    line_percent = 100.0 * all_lines_hit / all_lines
    branch_percent = all_branches ? 100.0 * all_branches_hit / all_branches : 0
    printf "LINES %d of %d (%.1f%%), target %d%%\n", all_lines_hit, all_lines, line_percent, line_target
    printf "BRANCHES %d of %d (%.1f%%), target %d%%\n", all_branches_hit, all_branches,
           branch_percent, branch_target
    printf "EXCLUDED %d points by %d exclusions\n", excluded_count, exclusion_count

    printf "" > missed_file
    for (where in missed_line) {
      split(where, part, SUBSEP)
      printf "%s:%d: line not run: %s\n", part[1], part[2], source_line(part[1], part[2]) > missed_file
    }
    for (where in missed_branch) {
      split(where, part, SUBSEP)
      printf "%s:%d: %s arm not taken: %s\n", part[1], part[2], part[3],
             source_line(part[1], part[2]) > missed_file
    }
    if (bad) { printf "coverage: %d errors in the inputs\n", bad > "/dev/stderr"; exit 1 }
    if (all_branches == 0) { print "coverage: no branch points" > "/dev/stderr"; exit 1 }
    if (line_percent < line_target || branch_percent < branch_target) exit 2
  }' "$exclusions" "$merged" >"$report" && code_result=0 || code_result=$?
sort -o "$cov/missed.txt" "$cov/missed.txt" 2>/dev/null || true
cat "$report"
[ "$code_result" -ne 1 ] || fail "line and branch report failed"
grep -q '^LINES ' "$report" && grep -q '^BRANCHES ' "$report" ||
  fail "report section LINES or BRANCHES missing"

# COVERGROUPS
# Every coverpoint and cross declared in the coverage class must appear in the data, with every
# bin hit.
"$root/dv/scripts/cov_summary.sh" "$merged" "$summary_mode" >"$cov/covergroups.txt" ||
  fail "cov_summary.sh failed"
cat "$cov/covergroups.txt"
[ -s "$covergroups" ] || fail "$covergroups missing"
declared=$(awk '
  /^[[:space:]]*covergroup / { group = $2; sub(/;.*/, "", group) }
  /^[[:space:]]*endgroup/ { group = "" }
  group != "" && match($0, /^[[:space:]]*[a-z_]+:[[:space:]]*(coverpoint|cross)/) {
    name = $1; sub(/:.*/, "", name); print group "." name
  }' "$covergroups")
[ -n "$declared" ] || fail "no coverpoints found in $covergroups"
absent=0
for point in $declared; do
  grep -q "^$point " "$cov/covergroups.txt" || {
    echo "coverage ($scope): coverpoint $point has no data" >&2
    absent=$((absent + 1))
  }
done
total=$(grep '^TOTAL ' "$cov/covergroups.txt") || fail "covergroup TOTAL line missing"
read -r _ bins_hit _ bins_all _ <<<"$total"
[ "$absent" -eq 0 ] || fail "$absent declared coverpoints without data"

result=0
if [ "$code_result" -eq 2 ]; then
  echo "coverage ($scope): line or branch coverage below ${line_target}% (missed points in $cov/missed.txt)" >&2
  result=1
fi
if [ "$bins_hit" != "$bins_all" ]; then
  echo "coverage ($scope): $((bins_all - bins_hit)) covergroup bins not hit" >&2
  result=1
fi
[ "$result" -eq 0 ] && echo "coverage ($scope): PASSED"
exit "$result"
