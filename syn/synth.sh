#!/usr/bin/env bash
# Synthesizes one build in the OpenROAD flow and times it at the slow corner.
set -euo pipefail

build=${1:?usage: syn/synth.sh small|large}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
work=$root/build/syn/$build
config=$root/syn/config_$build.mk
flow=(make -C "$work" -f "$flow_home/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-3}")

# RAM WRAPPERS ON MACRO MODELS
check=$root/build/syn/ram_check
mkdir -p "$work" "$check"
verilator --binary --timing -j "${NUM_CORES:-3}" -Wall --assert -DPDL_ASAP7_MACROS \
  --top-module pdl_ram_check_tb -Mdir "$check" \
  "$root"/rtl/pdl_ram_1rw.sv "$root"/rtl/pdl_ram_1r1w.sv "$root"/syn/macros/*.sv \
  "$root"/syn/check/*.sv > "$check/build.log"
"$check/Vpdl_ram_check_tb" +verilator+seed+1 | tee "$check/run.log"
grep -qx PASS "$check/run.log"

# SYNTHESIS
"${flow[@]}" synth

# TIMING AT THE SLOW CORNER
design=$("${flow[@]}" --no-print-directory print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: *//p')
libs=$("${flow[@]}" --no-print-directory print-LIB_FILES | sed -n 's/^LIB_FILES: *//p')
results=$work/results/asap7/$design/base
report=$work/report.txt
stat=$work/reports/asap7/$design/base/synth_stat.txt

{
  echo "design: $design"
  echo "command: syn/synth.sh $build"
  grep -E 'cells$|Chip area' "$stat" | tail -n 2
  grep -h 'Elapsed time' "$work"/logs/asap7/"$design"/base/1_*_yosys*.log
  echo
} > "$report"
"$root/syn/unit_table.py" "$stat" > "$work/units.rst"

DESIGN_NAME=$design LIB_FILES=$libs NETLIST=$results/1_2_yosys.v \
  SDC_FILE=$root/syn/constraint.sdc REPORT=$report PATHS=$work/paths.txt \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$work/sta.log"

cat "$report"
