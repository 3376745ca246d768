#!/bin/bash
build_dir=$1
list=$2
status=0
while read -r build mode seed jobs; do
  [[ -z "$build" || "$build" == \#* ]] && continue
  log="$build_dir/b$build.$mode.$seed.log"
  "$build_dir/b$build/Vtb_pdl_mc_front" +verilator+rand+reset+2 +verilator+seed+$seed \
    +seed=$seed +mode=$mode +jobs=$jobs > "$log" 2>&1
  if grep -q '^PASS' "$log"; then
    echo "PASS build $build $mode seed $seed"
  else
    echo "FAIL build $build $mode seed $seed ($log)"
    tail -5 "$log"
    status=1
  fi
done < "$list"
exit $status
