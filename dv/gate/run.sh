#!/usr/bin/env bash
# Gate-level checks of the layout build's synthesized netlist.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
netlist=${NETLIST:-$root/build/syn/layout/results/asap7/pdl_rfc_layout/base/1_2_yosys.v}
work=$root/build/gate
cells=$flow_home/platforms/asap7/verilog/stdcell
libs=$flow_home/platforms/asap7/lib/NLDM
mapfile -t tests < <(grep -v '^#' "$root/dv/gate/tests.list")

[ -f "$netlist" ] || { echo "gate: no netlist at $netlist, run syn/synth.sh layout first" >&2; exit 1; }
[ "${#tests[@]}" -gt 0 ] || { echo "gate: no test in dv/gate/tests.list" >&2; exit 1; }
mkdir -p "$work"

# RESET FROM X IN ICARUS
/usr/bin/time -f "%e s, %M KB" -o "$work/reset_build_time.txt" \
  iverilog -g2012 -s pdl_gate_reset_tb -o "$work/reset.vvp" "$root/dv/gate/pdl_gate_reset_tb.sv" \
  "$netlist" "$cells"/*RVT*.v "$cells/empty.v" "$root"/syn/macros/*.sv > "$work/reset_build.log" 2>&1 \
  || { tail -n 20 "$work/reset_build.log" >&2; exit 1; }
if grep -qi "mismatch\|error" "$work/reset_build.log"; then
  grep -i "mismatch\|error" "$work/reset_build.log" | head -n 10 >&2
  exit 1
fi
/usr/bin/time -f "%e s, %M KB" -o "$work/reset_run_time.txt" \
  vvp -n "$work/reset.vvp" > "$work/reset.log" 2>&1 || true
echo "gate: Icarus build $(cat "$work/reset_build_time.txt"), run $(cat "$work/reset_run_time.txt")"
grep -m 5 -E "^(PASS|FAIL|ERROR)" "$work/reset.log"
grep -q "^PASS" "$work/reset.log" || { echo "gate: reset from X failed" >&2; exit 1; }

# ONE TOP-LEVEL TEST IN VERILATOR
# Verilator does not take the sequential primitives of the ASAP7 cell models,
# so each cell is modelled from its Liberty function instead. The netlist
# keeps its hierarchy and cell instances, because Verilator reads it in far
# less memory than the same netlist flattened by Yosys. A cell without a
# function gets no model, so a netlist that uses one fails to build.
yosys -q -l "$work/cells.log" -p "
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  write_verilog -noattr $work/asap7_cells.v"

# Small C++ functions without optimization keep the compiler within a few GB
# and its time within the hour. The model is built again only when it is
# older than the netlist, since make does not see the netlist.
gate_model=(make -C "$root" -f dv/tb.mk VTOP="$work" JOBS="${JOBS:-2}"
  RTL_FILES="rtl/pdl_pkg.sv $netlist $work/asap7_cells.v syn/macros/*.sv"
  EXTRA_VFLAGS="--output-split 20000 --output-split-cfuncs 2000"
  MODEL_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
if [ ! "$work/layout/Vpdl_tb" -nt "$netlist" ]; then
  rm -f "$work/layout/Vpdl_tb"
  /usr/bin/time -f "%e s, %M KB" -o "$work/build_time.txt" \
    "${gate_model[@]}" "$work/layout/Vpdl_tb" "$work/content/layout/mandelbrot_10.yuv" \
    > "$work/build.log" 2>&1 \
    || { tail -n 20 "$work/build.log" >&2; echo "gate: the netlist model did not build" >&2; exit 1; }
  echo "gate: Verilator build $(cat "$work/build_time.txt")"
else
  echo "gate: Verilator model newer than the netlist, not built again"
fi

failed=0
for line in "${tests[@]}"; do
  read -r _ test seed budget <<< "$line"
  /usr/bin/time -f "%e s, %M KB" -o "$work/run_time.txt" \
    "${gate_model[@]}" top-run BUILD=layout TEST="$test" SEED="$seed" BUDGET="$budget" \
    > "$work/$test.log" 2>&1 || true
  echo "gate: $test run $(cat "$work/run_time.txt")"
  grep -m 5 -E "^TEST |ERROR|%Error" "$work/$test.log" || true
  if ! grep -q "^TEST $test layout PASSED" "$work/$test.log"; then
    echo "gate: $test failed on the netlist, see $work/$test.log" >&2
    failed=1
  fi
done
[ "$failed" = 0 ] || exit 1
echo "gate: PASS"
