#!/usr/bin/env bash
# runs top-level tests with one unit replaced by its laid-out netlist, at the build the unit was
# laid out at (small, or layout, which runs as the proof build at the layout sizes):
# dv/gate/run.sh <work folder> <unit> <build> <netlist> <test...>
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$(realpath -m "$1")
unit=$2
build=$3
netlist=$(realpath -m "$4")
shift 4
tests=("$@")
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}"
[[ -f $netlist ]] || { echo "no netlist $netlist" >&2; exit 1; }
[[ -f $root/rtl/$unit.sv ]] || { echo "no unit $unit" >&2; exit 1; }
grep -q "^module $unit\b" "$netlist" || { echo "no module $unit in $netlist" >&2; exit 1; }
[[ ${#tests[@]} -gt 0 ]] || { echo "no tests named" >&2; exit 1; }

# the testbench runs the layout build as its proof build
case $build in
  small) list=jfh_small.f ;;
  layout) list=jfh_proof.f ;;
  *)
    echo "unknown build '$build'" >&2
    exit 1
    ;;
esac

# only the line parsers take parameters in jfh_top
if grep -Pzq "\n\s*$unit\s*#\(" "$root/rtl/jfh_top.sv" && [[ $unit != jfh_line_rx ]]; then
  echo "$unit takes parameters in jfh_top, so one netlist cannot stand in for its instances" >&2
  exit 1
fi

# staged sources with the netlist in place of the unit
src=$work/src
rm -rf "$src"
mkdir -p "$src/rtl" "$src/dv/models" "$src/dv/sva"
cp "$root"/rtl/*.sv "$root"/rtl/*.f "$src/rtl/"
cp "$root"/dv/models/*.sv "$src/dv/models/"
if [[ $build == layout ]]; then
  cp "$root/rtl/jfh_layout.f" "$src/rtl/jfh_proof.f"
fi

# The line parser is laid out at its parameter defaults (LINE 0, RECOVERY 0), which only line 0
# has, so the netlist replaces that instance alone and the other lines keep their RTL.
module=$unit
if [[ $unit == jfh_line_rx ]]; then
  module=jfh_line_rx_gate
  sed "s/^module jfh_line_rx\b/module $module/" "$netlist" >"$src/rtl/$module.sv"
  echo "rtl/$module.sv" >>"$src/rtl/$list"
  perl -0pi -e 's/^([ \t]*)jfh_line_rx\s*#\((.*?)\)\s*u_line_rx\s*(\(.*?\n\s*\);)/${1}if (line == 0) begin : g_gate\n${1}  '"$module"' u_line_rx ${3}\n${1}end else begin : g_rtl\n${1}  jfh_line_rx #(${2}) u_line_rx ${3}\n${1}end/ms' \
    "$src/rtl/jfh_top.sv"
  grep -q "$module u_line_rx" "$src/rtl/jfh_top.sv" ||
    { echo "no line parser instance in jfh_top" >&2; exit 1; }
else
  cp "$netlist" "$src/rtl/$unit.sv"
fi

# Verilator runs the UDP flops of the platform's sequential models as blocking updates, and in a
# large netlist it can order a flop ahead of one that samples its output, which then takes the
# new value in the same edge. The sequential cells are therefore built from their Liberty
# functions, which update with nonblocking assignments, and the combinational models are kept.
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
liberty=("$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib)
[[ ${#liberty[@]} -eq 1 && -f ${liberty[0]} ]] ||
  { echo "no single sequential Liberty file of the platform" >&2; exit 1; }
yosys -q -p "read_liberty -ignore_miss_func ${liberty[0]}; write_verilog -noattr $src/rtl/asap7_seq_cells.v"
grep -q "^module DFF" "$src/rtl/asap7_seq_cells.v" ||
  { echo "no flop models from ${liberty[0]}" >&2; exit 1; }
ls "$cells"/*RVT*.v | grep -v "_SEQ_" >>"$src/rtl/$list"
echo "$src/rtl/asap7_seq_cells.v" >>"$src/rtl/$list"
echo "$cells/empty.v" >>"$src/rtl/$list"

# checkers that look inside the netlist have nothing to bind to
instance=u_${unit#jfh_}
for checker in "$root"/dv/sva/*.sv; do
  if grep -Eq "^bind $module\b|\b$instance\." "$checker"; then
    echo "left out $(basename "$checker")"
  else
    cp "$checker" "$src/dv/sva/"
  fi
done

logs=$work/logs
rm -f "$logs/passed" "$logs/failed"
make --no-print-directory -C "$root/dv" RTL_ROOT="$src" TB_BUILD="$work" JOBS="${JOBS:-2}" \
  -j"${JOBS:-2}" --output-sync=target "${tests[@]/#/run-}" || echo "the testbench did not build or run"

passed=0
for test in "${tests[@]}"; do
  if grep -qx "$test" "$logs/passed" 2>/dev/null; then
    passed=$((passed + 1))
  fi
done
echo "$unit netlist at the $build build: $passed of ${#tests[@]} tests passed"
[[ $passed -eq ${#tests[@]} ]]
