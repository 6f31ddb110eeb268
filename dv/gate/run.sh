#!/usr/bin/env bash
# runs top-level tests at the small build with one unit replaced by its laid-out netlist:
# dv/gate/run.sh <work folder> <unit> <netlist> <test...>
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$(realpath -m "$1")
unit=$2
netlist=$(realpath -m "$3")
shift 3
tests=("$@")
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}"
[[ -f $netlist ]] || { echo "no netlist $netlist" >&2; exit 1; }
[[ -f $root/rtl/$unit.sv ]] || { echo "no unit $unit" >&2; exit 1; }
grep -q "^module $unit\b" "$netlist" || { echo "no module $unit in $netlist" >&2; exit 1; }

# jfh_top sets parameters on the line parsers, which a netlist laid out at one setting cannot take
if grep -Pzq "\n\s*$unit\s*#\(" "$root/rtl/jfh_top.sv"; then
  echo "$unit takes parameters in jfh_top, so one netlist cannot stand in for its instances" >&2
  exit 1
fi

# staged sources with the netlist in place of the unit
src=$work/src
rm -rf "$src"
mkdir -p "$src/rtl" "$src/dv/models" "$src/dv/sva"
cp "$root"/rtl/*.sv "$root"/rtl/*.f "$src/rtl/"
cp "$netlist" "$src/rtl/$unit.sv"
cp "$root"/dv/models/*.sv "$src/dv/models/"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
ls "$cells"/*RVT*.v "$cells/empty.v" >>"$src/rtl/jfh_small.f"

# checkers that look inside the unit have nothing to bind to
instance=u_${unit#jfh_}
for checker in "$root"/dv/sva/*.sv; do
  if grep -Eq "^bind $unit\b|\b$instance\." "$checker"; then
    echo "left out $(basename "$checker")"
  else
    cp "$checker" "$src/dv/sva/"
  fi
done

logs=$work/logs
rm -f "$logs/passed" "$logs/failed"
make --no-print-directory -C "$root/dv" RTL_ROOT="$src" TB_BUILD="$work" JOBS="${JOBS:-2}" \
  -j"${JOBS:-2}" --output-sync=target "${tests[@]/#/run-}"

passed=0
for test in "${tests[@]}"; do
  if grep -qx "$test" "$logs/passed" 2>/dev/null; then
    passed=$((passed + 1))
  fi
done
echo "$unit netlist: $passed of ${#tests[@]} tests passed"
[[ $passed -eq ${#tests[@]} ]]
