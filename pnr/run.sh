#!/usr/bin/env bash
# lays out one unit at the small build with the OpenROAD flow and prints its sign-off figures:
# pnr/run.sh <output folder> <unit>
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "$1")
unit=$2
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}"
config=$root/pnr/$unit/config.mk
[[ -f $config ]] || { echo "no layout configuration for $unit" >&2; exit 1; }
mkdir -p "$out"
flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$out"
  NUM_CORES="${NUM_CORES:-$(nproc)}")

start=$(date +%s)
"${flow[@]}" finish
echo "layout of $unit took $(($(date +%s) - start)) s"

status=0
python3 "$root/pnr/report.py" "$out" "$unit" || status=1

# synthesized netlist from X
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
python3 "$root/pnr/reset_x.py" "$out/results/asap7/$unit/base/1_2_yosys.v" "$unit" "$out/reset_x" \
  "$cells"/*RVT*.v "$cells/empty.v" "$root"/dv/models/fake*.sv 2>"$out/reset_x.log" || status=1
exit $status
