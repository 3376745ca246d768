#!/usr/bin/env bash
set -uo pipefail

list=${1:?usage: run_top_tests.sh LIST VTOP BUILDS [JOBS [COVERAGE_DIR]]}
vtop=${2:?build folder}
builds=${3:?builds}
jobs=${4:-2}

# With a coverage folder the tests run on the coverage models, one data file per test
coverage=${5:-}
model=Vpdl_tb
[ -n "$coverage" ] && model=cov/Vpdl_tb

runs=$(mktemp)
trap 'rm -f "$runs"' EXIT

while read -r build test seed budget status reason; do
  case "$build" in ''|'#'*) continue ;; esac
  [[ " $builds " == *" $build "* ]] || continue
  echo "$build $test $seed $budget $status" >> "$runs"
done < "$list"

run_one() {
  local build=$1 test=$2 seed=$3 budget=$4
  local logs=$vtop/$build/logs data=()
  mkdir -p "$logs"
  if [ -n "$coverage" ]; then
    mkdir -p "$coverage/$build"
    rm -f "$coverage/$build/$test.$seed.dat"
    data=(+verilator+coverage+file+"$coverage/$build/$test.$seed.dat")
  fi
  "$vtop/$build/$model" +test="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +budget="$budget" +content="$vtop/content/$build" "${data[@]}" > "$logs/$test.log" 2>&1
}
export -f run_one
export vtop coverage model

if [ ! -s "$runs" ]; then
  echo "run_top_tests: no test of builds '$builds' in $list" >&2
  exit 1
fi

start=$(date +%s)
cut -d' ' -f1-4 "$runs" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

# A test passes only with its PASSED line. A test listed as known does not fail the run.
failed=0
known=0
while read -r build test seed budget status; do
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
  printf '%-6s %-20s seed %-6s %s  %s\n' "$build" "$test" "$seed" "$result" \
    "$(grep -m1 -E '^TEST |ERROR|%Error' "$log" 2>/dev/null | cut -c1-100)"
done < "$runs"
echo "top-level tests: $(wc -l < "$runs") run, $failed failed, $known known failures, $(( $(date +%s) - start )) s"
[ "$failed" -eq 0 ]
