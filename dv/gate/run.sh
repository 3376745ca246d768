#!/usr/bin/env bash
# Gate-level checks of the layout build's synthesized netlist.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
netlist=${NETLIST:-$root/build/syn/layout/results/asap7/pdl_rfc_layout/base/1_2_yosys.v}
work=$root/build/gate
cells=$flow_home/platforms/asap7/verilog/stdcell
libs=$flow_home/platforms/asap7/lib/NLDM
read -r _ test seed budget < <(grep -v '^#' "$root/dv/gate/tests.list" | head -n 1)

[ -f "$netlist" ] || { echo "gate: no netlist at $netlist, run syn/synth.sh layout first" >&2; exit 1; }
mkdir -p "$work"

# RESET FROM X IN ICARUS
iverilog -g2012 -s pdl_gate_reset_tb -o "$work/reset.vvp" "$root/dv/gate/pdl_gate_reset_tb.sv" \
  "$netlist" "$cells"/*RVT*.v "$cells/empty.v" "$root"/syn/macros/*.sv > "$work/reset_build.log" 2>&1 \
  || { tail -n 20 "$work/reset_build.log" >&2; exit 1; }
if grep -qi "mismatch\|error" "$work/reset_build.log"; then
  grep -i "mismatch\|error" "$work/reset_build.log" | head -n 10 >&2
  exit 1
fi
vvp -n "$work/reset.vvp" > "$work/reset.log" 2>&1 || true
grep -m 5 -E "^(PASS|FAIL|ERROR)" "$work/reset.log"
grep -q "^PASS" "$work/reset.log" || { echo "gate: reset from X failed" >&2; exit 1; }

# ONE TOP-LEVEL TEST IN VERILATOR
# The cells are flattened from their Liberty functions, because Verilator does
# not take the sequential primitives of the cell models. Macros stay as
# instances of the models in syn/macros.
yosys -q -l "$work/flatten.log" -p "
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  read_liberty -ignore_miss_func $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  read_verilog -sv $root/syn/macros/*.sv
  blackbox fakeram* fakeregfile*
  read_verilog $netlist
  hierarchy -top pdl_rfc_layout
  flatten
  hierarchy -top pdl_rfc_layout
  opt_clean
  write_verilog -noattr $work/pdl_rfc_layout_flat.v"

rm -f "$work/layout/Vpdl_tb"
make -C "$root" -f dv/tb.mk VTOP="$work" JOBS="${JOBS:-2}" \
  RTL_FILES="rtl/pdl_pkg.sv $work/pdl_rfc_layout_flat.v syn/macros/*.sv" \
  top-run BUILD=layout TEST=$test SEED=$seed BUDGET=$budget > "$work/$test.log" 2>&1 || true
grep -m 5 -E "^TEST |ERROR|%Error" "$work/$test.log" || true
grep -q "^TEST $test layout PASSED" "$work/$test.log" \
  || { echo "gate: $test failed on the netlist, see $work/$test.log" >&2; exit 1; }
echo "gate: PASS"
