#!/usr/bin/env bash
set -u
list="$1"
failed=0
while read -r name build seed args; do
  case "$name" in ''|\#*) continue ;; esac
  log="$BUILD_DIR/$name.log"
  # shellcheck disable=SC2086
  "$BUILD_DIR/$build/Vtb_pdl_loc" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +test="$name" $args >"$log" 2>&1
  if grep -q "^PASS tb_pdl_loc $name\$" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $log)"
    failed=1
  fi
done <"$list"
exit $failed
