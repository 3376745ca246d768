#!/usr/bin/env bash
set -u
list="$1"
failed=0
# Coverage models write one data file per line of the list
cov_args=()
[ -n "${COV_DIR:-}" ] && mkdir -p "$COV_DIR"
while read -r name build seed args; do
  case "$name" in ''|\#*) continue ;; esac
  log="$BUILD_DIR/$name.log"
  if [ -n "${COV_DIR:-}" ]; then
    rm -f "$COV_DIR/$name.dat"
    cov_args=(+verilator+coverage+file+"$COV_DIR/$name.dat")
  fi
  # shellcheck disable=SC2086
  "$BUILD_DIR/$build/Vtb_pdl_loc" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +test="$name" $args "${cov_args[@]}" >"$log" 2>&1
  if grep -q "^PASS tb_pdl_loc $name\$" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $log)"
    failed=1
  fi
done <"$list"
exit $failed
