#!/usr/bin/env bash
# Applies each mutant of table.tsv to a copy of the repository and runs its catching test.
# These are deliberate test bugs; the product RTL is never changed.
# Usage: mutants/run.sh [UNIT ...]   (default: the units listed in mutants/ci_units)
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
work=$root/build/mutants
jobs=${JOBS:-2}
units=("$@")
[ ${#units[@]} -gt 0 ] || mapfile -t units < <(grep -v '^#' mutants/ci_units)

mkdir -p "$work"

# The top-level mutants reuse the test content made by make test
for build in small large; do
  if grep -q $'\ttop '"$build" mutants/table.tsv && [ ! -d "$root/build/vtop/content/$build" ]; then
    echo "no test content in build/vtop/content/$build: run make test first" >&2
    exit 1
  fi
done

# Build and run commands per testbench: build, then one test; the test passes
# only if its pass line is printed.
bench_build() {
  case $1 in
    pack) echo "make -s -C dv/unit/pack $root_copy/build/vpack/$2/Vpdl_pack_tb" ;;
    loc) echo "make -s -C dv/unit/loc $root_copy/build/locdcmp/$2/Vtb_pdl_loc" ;;
    regs) echo "make -s -C dv/unit/regs $root_copy/build/regs/$2/Vtb_pdl_regs" ;;
    rc) echo "make -s -C dv/unit/rc $root_copy/build/vrc/$2/Vtb_pdl_rc" ;;
    top) echo "make -s -f dv/tb.mk $root_copy/build/vtop/$2/Vpdl_tb" ;;
  esac
}

run_one() {
  local id=$1 unit=$2 file=$3 old=$4 new=$5 test=$6
  local bench build name seed args
  read -r bench build name seed args <<<"$test"
  root_copy=$work/$id
  rm -rf "$root_copy"
  mkdir -p "$root_copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$root_copy" -xf -

  # Apply the fault to the one line that holds the old text
  if [ "$(grep -cF -- "$old" "$root_copy/$file")" -ne 1 ]; then
    echo "$id GONE (line not found once in $file)"
    return 0
  fi
  OLD=$old NEW=$new perl -0pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$root_copy/$file"

  if ! (cd "$root_copy" && eval "$(bench_build "$bench" "$build")") >"$root_copy/build.log" 2>&1; then
    echo "$id NOBUILD (see $root_copy/build.log)"
    return 0
  fi

  local log=$root_copy/run.log pass
  case $bench in
    pack)
      "$root_copy/build/vpack/$build/Vpdl_pack_tb" +test="$name" +seed="$seed" \
        +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1
      pass='^TEST PASSED' ;;
    loc)
      # shellcheck disable=SC2086
      "$root_copy/build/locdcmp/$build/Vtb_pdl_loc" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 +test="$name" $args >"$log" 2>&1
      pass="^PASS tb_pdl_loc $name\$" ;;
    regs)
      "$root_copy/build/regs/$build/Vtb_pdl_regs" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 >"$log" 2>&1
      pass='^PASS tb_pdl_regs' ;;
    rc)
      local budget plus
      read -r budget plus <<<"$args"
      # shellcheck disable=SC2086
      "$root_copy/build/vrc/$build/Vtb_pdl_rc" +verilator+seed+"$seed" +verilator+rand+reset+2 \
        +test="$name" +budget="$budget" $plus >"$log" 2>&1
      pass="^PASS tb_pdl_rc $name\$" ;;
    top)
      "$root_copy/build/vtop/$build/Vpdl_tb" +test="$name" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 +budget="$args" +content="$root/build/vtop/content/$build" >"$log" 2>&1
      pass="^TEST $name $build PASSED" ;;
  esac
  if grep -q "$pass" "$log"; then
    echo "$id SURVIVED ($unit: $test)"
  else
    echo "$id KILLED ($unit: $test)"
  fi
}
export -f run_one bench_build
export root work

selected=$(mktemp)
trap 'rm -f "$selected"' EXIT
tail -n +2 mutants/table.tsv | while IFS=$'\t' read -r id unit kind file old new test; do
  for u in "${units[@]}"; do
    [ "$u" = "$unit" ] && printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$old" "$new" "$test"
  done
done >"$selected"

results=$(xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ <"$selected")
echo "$results" | sort
waived=$(grep -v '^#' mutants/waived 2>/dev/null | cut -f1)
bad=0
while read -r id verdict _; do
  [ -n "$id" ] || continue
  case $verdict in
    KILLED | GONE | NOBUILD) ;;
    *) grep -qx "$id" <<<"$waived" || bad=1 ;;
  esac
done <<<"$results"
exit $bad
