#!/usr/bin/env bash
# lays out units one after another with the OpenROAD flow, each in its own folder, and checks
# each against the sign-off rules: pnr/run.sh <build folder> <unit...>
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
base=$(realpath -m "$1")
shift
[[ $# -gt 0 ]] || { echo "no unit named" >&2; exit 1; }
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

# one unit, leaving its verdict in result
lay_out() {
  local unit=$1
  local out=$base/$unit
  local config=$root/pnr/$unit/config.mk
  local flow build test failed=()
  if [[ ! -f $config ]]; then
    result="no layout configuration"
    return 1
  fi
  mkdir -p "$out"
  flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$out"
    NUM_CORES="${NUM_CORES:-$(nproc)}")

  # the layout build runs at the proof sizes, so its units take a proof test that cuts through,
  # buffers, drains and declares a loss
  build=$("${flow[@]}" print-JFH_BUILD | sed -n 's/^JFH_BUILD: //p')
  case $build in
    small) test=basic ;;
    layout) test=proof_dr2 ;;
    *)
      result="unknown build '$build'"
      return 1
      ;;
  esac

  # layout
  local start=$SECONDS
  if ! "${flow[@]}" finish; then
    result="layout did not finish"
    return 1
  fi
  echo "layout of $unit took $((SECONDS - start)) s"

  # sign-off figures
  python3 "$root/pnr/report.py" "$out" "$unit" | tee "$out/signoff.txt" || failed+=("sign-off")

  # synthesized netlist from X
  python3 "$root/pnr/reset_x.py" "$out/results/asap7/$unit/base/1_2_yosys.v" "$unit" "$out/reset_x" \
    "$cells"/*RVT*.v "$cells/empty.v" "$root"/dv/models/fake*.sv >"$out/reset_x.log" 2>&1 ||
    failed+=("reset from X")
  grep -h "reset from X" "$out/reset_x.log" || echo "reset from X did not run"

  # routed netlist in a top-level test
  JOBS=${JOBS:-2} "$root/dv/gate/run.sh" "$out/gate" "$unit" "$build" \
    "$out/results/asap7/$unit/base/6_final.v" "$test" >"$out/gate.log" 2>&1 ||
    failed+=("gate test $test")
  tail -1 "$out/gate.log"

  if [[ ${#failed[@]} -gt 0 ]]; then
    result="failed: $(printf '%s, ' "${failed[@]}" | sed 's/, $//') ($build build)"
    return 1
  fi
  result="passed ($build build, gate test $test)"
}

status=0
summary=()
for unit in "$@"; do
  result="did not finish"
  lay_out "$unit" || status=1
  summary+=("$(printf '%-12s %s' "$unit" "$result")")
done

echo "layout summary"
printf '  %s\n' "${summary[@]}"
exit $status
