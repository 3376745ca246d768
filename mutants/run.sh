#!/usr/bin/env bash
# Applies each mutant of table.tsv to a copy of the repository and runs its catching test.
# These are deliberate test bugs; the product RTL is never changed.
# Usage: mutants/run.sh [UNIT ...]   (default: the units listed in mutants/ci_units)
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
work=${MUTANT_WORK:-$root/build/mutants}
jobs=${JOBS:-2}
run_limit=${MUTANT_TIMEOUT:-3600} # wall-clock seconds per test run; running out is no kill

# The copies compile through ccache when it is installed. The base folder is the tree, which
# holds every copy, so that the copies share cache entries.
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
fi
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}

# BENCHES
bench_build() {
  local copy=$1 bench=$2 build=$3
  case $bench in
    pack) make -s -C "$copy/dv/unit/pack" "$copy/build/vpack/$build/Vpdl_pack_tb" ;;
    loc) make -s -C "$copy/dv/unit/loc" "$copy/build/locdcmp/$build/Vtb_pdl_loc" ;;
    regs) make -s -C "$copy/dv/unit/regs" "$copy/build/regs/$build/Vtb_pdl_regs" ;;
    rc) make -s -C "$copy/dv/unit/rc" "$copy/build/vrc/$build/Vtb_pdl_rc" ;;
    top) make -s -C "$copy" -f dv/tb.mk "$copy/build/vtop/$build/Vpdl_tb" ;;
    mc) make -s -C "$copy/dv/mc" "$copy/build/mc/$build/Vpdl_tb" ;;
    *) echo "unknown bench $bench" && return 1 ;;
  esac
}

# Runs one test; prints PASS, FAIL (the test's checks, watchdog or an assertion
# failed) or NOVERDICT (crash, time-out or no result line)
bench_run() {
  local copy=$1 bench=$2 build=$3 name=$4 seed=$5 args=$6 log=$7
  local pass fail budget plus
  local common=(+verilator+seed+"$seed" +verilator+rand+reset+2)
  case $bench in
    pack)
      timeout "$run_limit" "$copy/build/vpack/$build/Vpdl_pack_tb" +test="$name" +seed="$seed" \
        "${common[@]}" >"$log" 2>&1
      pass='^TEST PASSED'
      fail='TEST FAILED|FAIL:|watchdog' ;;
    loc)
      # shellcheck disable=SC2086
      timeout "$run_limit" "$copy/build/locdcmp/$build/Vtb_pdl_loc" "${common[@]}" \
        +test="$name" $args >"$log" 2>&1
      pass="^PASS tb_pdl_loc $name\$"
      fail='^FAIL tb_pdl_loc|watchdog' ;;
    regs)
      timeout "$run_limit" "$copy/build/regs/$build/Vtb_pdl_regs" "${common[@]}" >"$log" 2>&1
      pass='^PASS tb_pdl_regs'
      fail='FAIL|watchdog' ;;
    rc)
      read -r budget plus <<<"$args"
      # shellcheck disable=SC2086
      timeout "$run_limit" "$copy/build/vrc/$build/Vtb_pdl_rc" "${common[@]}" \
        +test="$name" +budget="$budget" $plus >"$log" 2>&1
      pass="^PASS tb_pdl_rc $name\$"
      fail='^FAIL tb_pdl_rc' ;;
    top)
      timeout "$run_limit" "$copy/build/vtop/$build/Vpdl_tb" +test="$name" "${common[@]}" \
        +budget="$args" +content="$root/build/vtop/content/$build" >"$log" 2>&1
      pass="^TEST $name $build PASSED"
      fail="^TEST $name $build FAILED" ;;
    mc)
      timeout "$run_limit" "$copy/build/mc/$build/Vpdl_tb" +test="$name" "${common[@]}" \
        +budget="$args" +content="$root/build/mc/content/$build" >"$log" 2>&1
      pass="^TEST $name $build PASSED"
      fail="^TEST $name $build FAILED" ;;
  esac
  if grep -qE "$pass" "$log"; then
    echo PASS
  elif grep -qE "$fail|Assertion failed" "$log"; then
    echo FAIL
  else
    echo NOVERDICT
  fi
}

# Copies the tree without build output or history
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}

# Puts the fault on the chosen line of the copy. The occurrence n/m names the
# n-th of the m lines that hold the old text, so a change in m means the row
# must be looked at again before it can be applied.
apply_fault() {
  local copy=$1 file=$2 old=$3 new=$4 occurrence=$5
  local nth=${occurrence%/*} total=${occurrence#*/} found
  found=$(grep -cF -- "$old" "$copy/$file")
  if [ "$found" -eq 0 ]; then
    echo GONE
  elif [ "$found" -ne "$total" ]; then
    echo "MOVED ($found lines hold the old text, the table names $occurrence)"
  else
    OLD=$old NEW=$new NTH=$nth perl -pi -e \
      'if (index($_, $ENV{OLD}) >= 0 && ++$n == $ENV{NTH}) { s/\Q$ENV{OLD}\E/$ENV{NEW}/ }' \
      "$copy/$file"
    if cmp -s "$root/$file" "$copy/$file"; then
      echo "UNCHANGED (the fault did not apply)"
    else
      echo APPLIED
    fi
  fi
}

# UNMUTATED TREE
# Every test of the selection must pass on the unmutated tree, or its kills
# mean nothing. One copy is shared, and its models are built before the rows
# that use the same bench, so that the rows find the compiler cache filled.
base_build() {
  local bench=$1 build=$2 copy=$work/base
  if bench_build "$copy" "$bench" "$build" >"$copy/build-$bench-$build.log" 2>&1; then
    echo "BASE $bench $build built"
  else
    echo "BASE $bench $build NOBUILD (see $copy/build-$bench-$build.log)"
  fi
}

base_test() {
  local bench=$1 build=$2 name=$3 seed=$4 args=$5 copy=$work/base verdict
  if ! bench_build "$copy" "$bench" "$build" >>"$copy/build-$bench-$build.log" 2>&1; then
    echo "BASE $bench $build $name $seed NOBUILD"
    return 0
  fi
  verdict=$(bench_run "$copy" "$bench" "$build" "$name" "$seed" "$args" \
    "$copy/$bench-$build-$name-$seed.log")
  echo "BASE $bench $build $name $seed $verdict"
}

# MUTANTS
row_one() {
  local id=$1 unit=$2 file=$4 old=$5 new=$6 test=$7 occurrence=$8
  local bench build name seed args copy=$work/$id applied verdict
  read -r bench build name seed args <<<"$test"
  copy_tree "$copy"
  applied=$(apply_fault "$copy" "$file" "$old" "$new" "$occurrence")
  case $applied in
    APPLIED) ;;
    GONE)
      echo "$id GONE (the line is no longer in $file)"
      return 0 ;;
    *)
      echo "$id NOTAPPLIED $applied"
      return 0 ;;
  esac

  # A row proved equivalent runs its eqy proof instead of the test
  if [ -f "mutants/eqy/$id.eqy" ]; then
    mkdir -p "$copy/eqy"
    ln -s "$root/rtl" "$copy/eqy/gold"
    ln -s "$copy/rtl" "$copy/eqy/gate"
    cp "mutants/eqy/$id.eqy" "$copy/eqy/"
    # eqy leaves its verdict as a file named PASS in its work folder
    if (cd "$copy/eqy" && timeout "$run_limit" eqy -f "$id.eqy") >"$copy/eqy.log" 2>&1 &&
      [ -f "$copy/eqy/$id/PASS" ]; then
      echo "$id EQUIVALENT (eqy, mutants/eqy/$id.eqy)"
    else
      echo "$id UNPROVED (eqy did not pass, see $copy/eqy.log)"
    fi
    return 0
  fi

  if ! bench_build "$copy" "$bench" "$build" >"$copy/build.log" 2>&1; then
    echo "$id NOBUILD (see $copy/build.log)"
    return 0
  fi
  verdict=$(bench_run "$copy" "$bench" "$build" "$name" "$seed" "$args" "$copy/run.log")
  case $verdict in
    FAIL) echo "$id KILLED ($unit: $test)" ;;
    PASS) echo "$id SURVIVED ($unit: $test)" ;;
    *) echo "$id NOVERDICT ($unit: $test, see $copy/run.log)" ;;
  esac
}
# JOBS
# make runs each job by calling this script again with --job, and the job writes its verdict
# to a file of its own under results/.
if [ "${1:-}" = --job ]; then
  job=$2 name=$3
  case $job in
    base_build) base_build "$name" "$4" ;;
    base_test) IFS=$'\t' read -r bench build test seed args < <(sed -n "${name}p" "$work/tests") &&
      base_test "$bench" "$build" "$test" "$seed" "$args" ;;
    row) IFS=$'\t' read -r id unit kind file old new test occurrence < <(
      awk -F'\t' -v id="$name" '$1 == id' "$work/rows.tsv") &&
      row_one "$id" "$unit" "$kind" "$file" "$old" "$new" "$test" "$occurrence" ;;
  esac >"$work/results/$job.$name${4:+.$4}" 2>&1
  exit 0
fi

# ROW SELECTION
units=("$@")
[ ${#units[@]} -gt 0 ] || mapfile -t units < <(grep -v '^#' mutants/ci_units)
start=$(date +%s)
rm -rf "$work"
mkdir -p "$work/results"
selected=$work/rows.tsv
tests=$work/tests
tail -n +2 mutants/table.tsv | while IFS=$'\t' read -r id unit kind file old new test occurrence; do
  for u in "${units[@]}"; do
    [ "$u" = "$unit" ] && printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
      "$id" "$unit" "$kind" "$file" "$old" "$new" "$test" "$occurrence"
  done
done >"$selected"
if [ ! -s "$selected" ]; then
  echo "no rows for units: ${units[*]}" >&2
  exit 1
fi

# Top-level and engine test content is made once, outside the copies
for build in small large; do
  if cut -f7 "$selected" | grep -q "^top $build " &&
    ! make -s -f dv/tb.mk "$root/build/vtop/content/$build/mandelbrot_10.yuv" >/dev/null; then
    echo "cannot make the $build test content" >&2
    exit 1
  fi
done
for build in small large dual; do
  if cut -f7 "$selected" | grep -q "^mc $build " &&
    ! make -s -C dv/mc "$root/build/mc/content/$build/mandelbrot_10.yuv" >/dev/null; then
    echo "cannot make the engine's $build test content" >&2
    exit 1
  fi
done

copy_tree "$work/base"

# A makefile of the jobs: the base builds, then the rows, the top-level and engine rows first
# because they take longest, and the base tests last. Each row and base test waits for the
# base build of its bench. A row whose line is gone from the tree, or that is proved by eqy,
# needs no base test.
while IFS=$'\t' read -r id _ _ file old _ test _; do
  [ -f "mutants/eqy/$id.eqy" ] && continue
  grep -qF -- "$old" "$file" && echo "$test"
done <"$selected" | sort -u | tr ' ' '\t' | sed 's/\t/ /5g' >"$tests"
jobs_file=$work/jobs.mk
script=$root/mutants/run.sh
{
  echo "all:"
  cut -f1,2 "$tests" | sort -ru | while IFS=$'\t' read -r bench build; do
    printf 'all: base/%s/%s\nbase/%s/%s:\n\t+@%s --job base_build %s %s\n' \
      "$bench" "$build" "$bench" "$build" "$script" "$bench" "$build"
  done
  for first in yes no; do
    while IFS=$'\t' read -r id _ _ _ _ _ test _; do
      [[ $test == top\ * || $test == mc\ * ]] && long=yes || long=no
      [ "$long" = "$first" ] || continue
      read -r bench build _ <<<"$test"
      base=
      grep -q "^$bench"$'\t'"$build"$'\t' "$tests" && base=base/$bench/$build
      printf 'all: row/%s\nrow/%s: %s\n\t+@%s --job row %s\n' "$id" "$id" "$base" "$script" "$id"
    done <"$selected"
  done
  line=0
  while IFS=$'\t' read -r bench build _; do
    line=$((line + 1))
    printf 'all: test/%s\ntest/%s: base/%s/%s\n\t+@%s --job base_test %s\n' \
      "$line" "$line" "$bench" "$build" "$script" "$line"
  done <"$tests"
} >"$jobs_file"

# The jobs take slots of the caller's job server, or run JOBS at a time without one
parallel=(-j "$jobs")
[[ ${MAKEFLAGS:-} == *jobserver* ]] && parallel=()
export MUTANT_WORK=$work MUTANT_TIMEOUT=$run_limit
make -s -k --no-print-directory "${parallel[@]}" -f "$jobs_file" all >"$work/make.log" 2>&1 ||
  echo "mutants: the job make failed (see $work/make.log)" >&2

# Every job must have left its verdict
results=$(
  grep -o '^[a-z]*/[^:]*:' "$jobs_file" | tr -d : | while read -r job; do
    IFS=/ read -r kind name extra <<<"$job"
    case $kind in
      base) file=$work/results/base_build.$name.$extra ;;
      test) file=$work/results/base_test.$name ;;
      row) file=$work/results/row.$name ;;
    esac
    if [ -s "$file" ]; then
      cat "$file"
    elif [ "$kind" = row ]; then
      echo "$name NORESULT (see $work/make.log)"
    else
      echo "BASE $job NORESULT (see $work/make.log)"
    fi
  done
)

# VERDICT
echo "$results" | grep '^BASE' | sort
echo "$results" | grep -v '^BASE' | sort
waived=$(grep -v '^#' mutants/waived 2>/dev/null | cut -f1)
bad=0
while read -r first second rest; do
  [ -n "$first" ] || continue
  if [ "$first" = BASE ]; then
    case $rest in *PASS | *built) ;; *) bad=1 ;; esac
    continue
  fi
  case $second in
    KILLED | GONE | NOBUILD | EQUIVALENT) ;;
    SURVIVED) grep -qx "$first" <<<"$waived" || bad=1 ;;
    *) bad=1 ;;
  esac
done <<<"$results"
rows=$(wc -l <"$selected")
echo "mutants: $rows rows of units ${units[*]}, $(($(date +%s) - start)) s wall time"
[ "$bad" -eq 0 ] || echo "mutants: FAILED (a survivor not waived, a row not applied or a failing base test)"
exit $bad
