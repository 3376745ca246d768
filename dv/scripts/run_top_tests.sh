#!/usr/bin/env bash
# Usage: run_top_tests.sh order BUILDS TIMES LIST...
#        run_top_tests.sh run VTOP BUILD TEST SEED BUDGET [COVERAGE_DIR]
#        run_top_tests.sh report LIST VTOP BUILDS RUNS_MADE [TIMES_OUT]
# RUN_SET=ci takes the lines without the word long after the status, RUN_SET=long only those,
# and RUN_SET=all or no RUN_SET every line.
set -uo pipefail

run_set=${RUN_SET:-all}
case $run_set in
  ci | long | all) ;;
  *)
    echo "run_top_tests: RUN_SET must be ci, long or all, not $run_set" >&2
    exit 1
    ;;
esac

# A line of the lists, in the chosen builds and set. A sixth column other than long is an
# error, so a mistyped mark cannot move a run.
taken='
  function taken(builds, set) {
    if ($1 ~ /^#/ || NF < 4 || index(builds, " " $1 " ") == 0) return 0
    if (NF >= 6 && $6 != "long") {
      print "run_top_tests: " FILENAME ": unknown mark " $6 " of " $1 " " $2 > "/dev/stderr"
      failed = 1
      return 0
    }
    if (set == "ci") return $6 != "long"
    if (set == "long") return $6 == "long"
    return 1
  }
  END { if (failed) exit 1 }'

# RUN ORDER
# Prints build/test/seed/budget for every run of the lists on the chosen builds, the longest
# first by the CPU seconds of the times file. The runs the file does not know go first, the
# largest clock budget first.
order() {
  local builds=$1 times=$2
  shift 2
  local runs
  runs=$(awk -v builds=" $builds " -v set="$run_set" -v times="$times" "$taken"'
    BEGIN {
      while ((getline line < times) > 0)
        if (line !~ /^#/ && split(line, field, " ") >= 4) seconds[field[1] " " field[2]] = field[4]
    }
    taken(builds, set) {
      key = $1 " " $2
      print ((key in seconds) ? seconds[key] : 1e9 + $4), $1 "/" $2 "/" $3 "/" $4
    }' "$@") || return 1
  [ -z "$runs" ] || sort -k1,1gr -s <<<"$runs" | cut -d' ' -f2
}

# ONE RUN
# Never fails, so that make goes on with the other runs. The log and the verdict are read by
# report.
run() {
  local vtop=$1 build=$2 test=$3 seed=$4 budget=$5 coverage=${6:-}
  local logs=$vtop/$build/logs model=$vtop/$build/Vpdl_tb data=()
  mkdir -p "$logs"
  rm -f "$logs/$test.log" "$logs/$test.time"
  if [ -n "$coverage" ]; then
    model=$vtop/$build/cov/Vpdl_tb
    mkdir -p "$coverage/$build"
    rm -f "$coverage/$build/$test.$seed.dat"
    data=(+verilator+coverage+file+"$coverage/$build/$test.$seed.dat")
  fi
  TIMEFORMAT='%R %U %S'
  {
    time "$model" +test="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +budget="$budget" +content="$vtop/content/$build" "${data[@]}" >"$logs/$test.log" 2>&1
  } 2>"$logs/$test.time"
  return 0
}

# REPORT
# A test passes only with its PASSED line. A test listed as known does not fail the run.
report() {
  local list=$1 vtop=$2 builds=$3 made=$4 times_out=${5:-}
  local runs failed=0 known=0 count=0 log result wall cpu user kernel
  runs=$(awk -v builds=" $builds " -v set="$run_set" "$taken"'
    taken(builds, set) { print $1, $2, $3, $4, $5 }' "$list") || return 1
  if [ -z "$runs" ] && [ "$run_set" = long ] && [ "$made" = 0 ]; then
    echo "top-level tests: no line of builds '$builds' is marked long"
    return 0
  elif [ -z "$runs" ]; then
    echo "run_top_tests: no test of builds '$builds' and set $run_set in $list" >&2
    return 1
  fi
  [ -n "$times_out" ] && echo "# build test seed cpu_seconds wall_seconds" >"$times_out"
  while read -r build test seed budget status; do
    count=$((count + 1))
    log=$vtop/$build/logs/$test.log
    if grep -q "^TEST $test $build PASSED" "$log" 2>/dev/null; then
      result=PASS
      [ "$status" = known ] && result="PASS (listed as known issue)"
    else
      result=FAIL
      if [ "$status" = known ]; then
        result="FAIL (known issue)"
        known=$((known + 1))
      else
        failed=$((failed + 1))
      fi
    fi
    cpu=-
    if read -r wall user kernel <"$vtop/$build/logs/$test.time" 2>/dev/null; then
      cpu=$(awk -v user="$user" -v kernel="$kernel" 'BEGIN { printf "%.1f", user + kernel }')
      [ -n "$times_out" ] && echo "$build $test $seed $cpu $wall" >>"$times_out"
    fi
    printf '%-6s %-28s seed %-6s %6s s  %s  %s\n' "$build" "$test" "$seed" "$cpu" "$result" \
      "$(grep -m1 -E '^TEST |ERROR|%Error' "$log" 2>/dev/null | cut -c1-100)"
  done <<<"$runs"
  echo "top-level tests: $count run, $failed failed, $known known failures"
  if [ "$made" != "$count" ]; then
    echo "run_top_tests: the lists hold $count runs, but $made were made" >&2
    return 1
  fi
  [ "$failed" -eq 0 ]
}

command=${1:?usage: run_top_tests.sh order|run|report ...}
shift
case $command in
  order | run | report) "$command" "$@" ;;
  *)
    echo "run_top_tests: unknown command $command" >&2
    exit 1
    ;;
esac
