#!/usr/bin/env bash
# Lays out one unit in the OpenROAD flow and reads its sign-off figures.
set -euo pipefail

unit=${1:?usage: syn/pnr.sh UNIT (syn/config_UNIT.mk) or mc_UNIT (syn/config_mc_unit.mk)}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
work=$root/build/pnr/$unit
config=$root/syn/config_$unit.mk
if [[ $unit == mc_* && ! -f $config ]]; then
  config=$root/syn/config_mc_unit.mk
  export PDL_MC_UNIT=${unit#mc_}
fi
flow=(make -C "$work" -f "$flow_home/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-4}")

if [ ! -f "$config" ]; then
  echo "pnr: no config $config" >&2
  exit 1
fi

# FLOW
# The flow's make keeps finished steps, so a rerun starts at the first
# missing result. Remove build/pnr/<unit> after a change to the RTL or config.
mkdir -p "$work"
start=$(date +%s)
status=0
"${flow[@]}" finish > "$work/flow.log" 2>&1 || status=$?
minutes=$(( ($(date +%s) - start + 59) / 60 ))
if [ "$status" -ne 0 ]; then
  echo "pnr: the flow stopped (exit $status), see $work/flow.log" >&2
  tail -n 20 "$work/flow.log" >&2
fi

# SIGN-OFF FIGURES
design=$("${flow[@]}" --no-print-directory print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: *//p')
{
  echo "design: $design"
  echo "command: syn/pnr.sh $unit"
  echo "this run: $minutes min with NUM_CORES=${NUM_CORES:-4}"
  "$root/syn/pnr_report.py" "$work/reports/asap7/$design/base" "$work/logs/asap7/$design/base"
} > "$work/report.txt" || status=1

cat "$work/report.txt"
exit "$status"
