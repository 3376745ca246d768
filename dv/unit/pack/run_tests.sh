#!/bin/sh
# Runs every line of a test list against the pdl_pack testbench builds.
# A line marked known is a listed known issue: it runs, and a failure is
# reported without failing the run.
set -u
build=$1
list=$2
coverage=${3:-}
mkdir -p "$build/logs"
[ -n "$coverage" ] && mkdir -p "$coverage"
passed=0
failed=0
known=0

while read -r target test seed status; do
  case "$target" in
    '' | '#'*) continue ;;
  esac
  log="$build/logs/$target-$test-$seed.log"
  sim="$build/$target/Vpdl_pack_tb"
  data=
  if [ -n "$coverage" ]; then
    rm -f "$coverage/$target-$test-$seed.dat"
    data=+verilator+coverage+file+$coverage/$target-$test-$seed.dat
  fi
  # shellcheck disable=SC2086
  if [ -x "$sim" ] && "$sim" +test="$test" +seed="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 $data > "$log" 2>&1 && grep -q '^TEST PASSED' "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  if [ "${status:-}" = known ]; then
    echo "$result (known issue) $target $test seed $seed"
    [ "$result" = FAIL ] && known=$((known + 1))
  elif [ "$result" = PASS ]; then
    echo "PASS $target $test seed $seed"
    passed=$((passed + 1))
  else
    echo "FAIL $target $test seed $seed, see $log"
    failed=$((failed + 1))
  fi
done < "$list"

echo "pdl_pack: $passed passed, $failed failed, $known known issues failing"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
