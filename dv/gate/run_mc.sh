#!/usr/bin/env bash
# Gate-level checks of the engine's small-build netlist.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
netlist=${NETLIST:-$root/build/syn/mc_small/results/asap7/pdl_mc_small/base/1_2_yosys.v}
work=${GATE_MC_BUILD:-$root/build/gate_mc}
cells=$flow_home/platforms/asap7/verilog/stdcell
libs=$flow_home/platforms/asap7/lib/NLDM
mapfile -t tests < <(grep -v '^#' "$root/dv/gate/mc_tests.list")

[ -f "$netlist" ] || { echo "gate: no netlist at $netlist, run syn/synth.sh mc_small first" >&2; exit 1; }
[ "${#tests[@]}" -gt 0 ] || { echo "gate: no test in dv/gate/mc_tests.list" >&2; exit 1; }
mkdir -p "$work"

# RESET FROM X IN ICARUS
/usr/bin/time -f "%e s, %M KB" -o "$work/reset_build_time.txt" \
  iverilog -g2012 -s pdl_gate_mc_reset_tb -o "$work/reset.vvp" \
  "$root/dv/gate/pdl_gate_mc_reset_tb.sv" "$netlist" "$cells"/*RVT*.v "$cells/empty.v" \
  "$root"/syn/macros/*.sv > "$work/reset_build.log" 2>&1 \
  || { tail -n 20 "$work/reset_build.log" >&2; exit 1; }
if grep -qi "mismatch\|error" "$work/reset_build.log"; then
  grep -i "mismatch\|error" "$work/reset_build.log" | head -n 10 >&2
  exit 1
fi
/usr/bin/time -f "%e s, %M KB" -o "$work/reset_run_time.txt" \
  vvp -n "$work/reset.vvp" > "$work/reset.log" 2>&1 || true
echo "gate: Icarus build $(cat "$work/reset_build_time.txt"), run $(cat "$work/reset_run_time.txt")"
grep -m 5 -E "^(PASS|FAIL|ERROR)" "$work/reset.log" || true
grep -q "^PASS" "$work/reset.log" || { echo "gate: reset from X failed" >&2; exit 1; }

# TOP-LEVEL TEST IN VERILATOR
# Each cell is modelled from its Liberty function, as in run.sh, because
# Verilator does not take the sequential primitives of the cell models.
yosys -q -l "$work/cells.log" -p "
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  write_verilog -noattr $work/asap7_cells.v"

# The engine testbench's files and flags are read from its own makefile, and
# the netlist takes the place of rtl/pdl_mc_small.f.
tb_make=(make -s -C "$root/dv/mc" MC_BUILD="$work" MC_BUILDS=small)
tb_value() { "${tb_make[@]}" --no-print-directory --eval "print: ; @echo \$($1)" print; }
read -r -a tb_files <<< "$(tb_value TB_FILES)"
read -r -a tb_c <<< "$(tb_value TB_C)"
read -r -a vflags <<< "$(tb_value VFLAGS)"
[ "${#tb_files[@]}" -gt 0 ] && [ "${#vflags[@]}" -gt 0 ] \
  || { echo "gate: no testbench files or flags from dv/mc/Makefile" >&2; exit 1; }
model=$work/small/Vpdl_tb

if [ ! "$model" -nt "$netlist" ]; then
  rm -f "$model"
  mkdir -p "$work/small"
  cd "$root"
  /usr/bin/time -f "%e s, %M KB" -o "$work/verilate_time.txt" \
    verilator "${vflags[@]}" -Irtl -Idv/mc/env -Idv/mc/tests -Idv/mc/tb -CFLAGS "-I$root/sw" \
    --output-split 20000 --output-split-cfuncs 2000 -Mdir "$work/small/obj" -o ../Vpdl_tb \
    rtl/pdl_pkg.sv rtl/pdl_mc_pkg.sv "$netlist" "$work/asap7_cells.v" syn/macros/*.sv \
    "${tb_files[@]}" "${tb_c[@]}" > "$work/build.log" 2>&1 \
    || { tail -n 20 "$work/build.log" >&2; echo "gate: the netlist did not verilate" >&2; exit 1; }
  /usr/bin/time -f "%e s, %M KB" -o "$work/compile_time.txt" \
    make -C "$work/small/obj" -f Vpdl_mc_tb.mk -j"${JOBS:-2}" OPT_FAST=-O0 OPT_SLOW=-O0 \
    OPT_GLOBAL=-O0 >> "$work/build.log" 2>&1 \
    || { tail -n 20 "$work/build.log" >&2; echo "gate: the netlist model did not build" >&2; exit 1; }
  echo "gate: Verilator $(cat "$work/verilate_time.txt"), C++ $(cat "$work/compile_time.txt")"
else
  echo "gate: Verilator model newer than the netlist, not built again"
fi
"${tb_make[@]}" content > "$work/content.log" 2>&1 \
  || { tail -n 20 "$work/content.log" >&2; exit 1; }

failed=0
for line in "${tests[@]}"; do
  read -r build test seed budget <<< "$line"
  /usr/bin/time -f "%e s, %M KB" -o "$work/run_time.txt" \
    "$model" +test="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +budget="$budget" +content="$work/content/$build" > "$work/$test.log" 2>&1 || true
  echo "gate: $test run $(cat "$work/run_time.txt")"
  grep -m 5 -E "^TEST |ERROR|%Error" "$work/$test.log" || true
  if ! grep -q "^TEST $test $build PASSED" "$work/$test.log"; then
    echo "gate: $test failed on the netlist, see $work/$test.log" >&2
    failed=1
  fi
done
[ "$failed" = 0 ] || exit 1
echo "gate: PASS"
