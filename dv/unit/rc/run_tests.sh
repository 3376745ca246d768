#!/usr/bin/env bash
set -u
list="$1"
failed=0
# Coverage models write one data file per line of the list
cov_args=()
[ -n "${COV_DIR:-}" ] && mkdir -p "$COV_DIR"
while read -r name build seed budget args; do
  case "$name" in ''|\#*) continue ;; esac
  test="${name%%.*}"
  log="$BUILD_DIR/$name.$build.log"
  if [ -n "${COV_DIR:-}" ]; then
    rm -f "$COV_DIR/$name.$build.dat"
    cov_args=(+verilator+coverage+file+"$COV_DIR/$name.$build.dat")
  fi
  # shellcheck disable=SC2086
  "$BUILD_DIR/$build/Vtb_pdl_rc" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +test="$test" +budget="$budget" $args "${cov_args[@]}" >"$log" 2>&1
  if grep -q "^PASS tb_pdl_rc $test\$" "$log"; then
    echo "PASS $name $build"
  else
    echo "FAIL $name $build (see $log)"
    failed=1
  fi
  grep "^INFO" "$log" | sed "s/^/  /"
done <"$list"
exit $failed
