#!/usr/bin/env bash
# synthesizes a build, or one unit of it, with the OpenROAD flow and times it at the slow corner:
# BUILD_SIZE=large|small syn/run.sh <output folder> [top module]
# VERILOG_TOP_PARAMS sets a sub-module's parameters and SYNTH_BLACKBOXES names modules left as black boxes
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$root/build/syn}")
top=${2:-jfh_top}
export BUILD_SIZE=${BUILD_SIZE:-large}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}"
mkdir -p "$out"
flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$out" DESIGN_NAME="$top" DESIGN_NICKNAME="$top" NUM_CORES="${NUM_CORES:-$(nproc)}")

netlist=$out/results/asap7/$top/base/1_2_yosys.v
target=synth
if [ -n "${SYNTH_BLACKBOXES:-}" ]; then
  target=$netlist
fi

start=$(date +%s)
/usr/bin/time -f "peak memory of synthesis: %M KiB" "${flow[@]}" "$target"
echo "synthesis of $top at the $BUILD_SIZE build took $(($(date +%s) - start)) s"

# the flow's database and OpenSTA read no parameters on a black-box instance, so they are dropped
if [ -n "${SYNTH_BLACKBOXES:-}" ]; then
  # line by line, because a substitution on the whole file slows down past a few instances
  perl -ne 'if (/^(\s*\w+) #\($/) { $name = $1; $skip = 1; next }
    if ($skip) { if (/^\s*\)(.*)$/s) { print "$name$1"; $skip = 0 } next }
    print' "$netlist" >"${netlist%.v}_sta.v"
  netlist=${netlist%.v}_sta.v
fi

export JFH_TOP=$top
export JFH_NETLIST=$netlist
export JFH_SDC=$root/pnr/constraint.sdc
export JFH_REPORTS=$out/sta
JFH_LIBS=$("${flow[@]}" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
export JFH_LIBS
mkdir -p "$JFH_REPORTS"
sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$out/sta.log"
python3 "$root/syn/summary.py" "$JFH_REPORTS" "$out/reports/asap7/$top/base/synth_stat.txt"
