#!/usr/bin/env bash
# prints the sign-off figures of one finished layout and fails on a missing report or section:
# pnr/report.sh <output folder> <unit>
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath "$1")
unit=$2
reports=$out/reports/asap7/$unit/base
logs=$out/logs/asap7/$unit/base
make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/pnr/$unit/config.mk" WORK_HOME="$out" \
  RUN_SCRIPT="$root/pnr/report.tcl" RUN_LOG_NAME_STEM=jfh_report run >/dev/null

field() {
  local value
  value=$(sed -nE "$2" "$1" | head -1)
  [[ -n $value ]] || { echo "missing: $3 in $1" >&2; exit 1; }
  echo "$value"
}
setup=$(field "$reports/jfh_setup_wc.rpt" 's/^ *(-?[0-9.]+) +slack.*/\1/p' "setup slack")
hold=$(field "$reports/jfh_hold_bc.rpt" 's/^ *(-?[0-9.]+) +slack.*/\1/p' "hold slack")
area=$(field "$reports/jfh_area.rpt" 's/^Design area ([0-9.]+) um.*/\1/p' "design area")
utilisation=$(field "$reports/jfh_area.rpt" 's/.* ([0-9.]+)% utilization.*/\1/p' "utilisation")
cells=$(field "$reports/jfh_cells.rpt" 's/^ *Total +([0-9]+).*/\1/p' "cell total")
macros=$(field "$reports/jfh_cells.rpt" 's/^ *Macro +([0-9]+).*/\1/p' "macro count")
unrouted=$(field "$reports/jfh_nets.rpt" 's/^unrouted nets ([0-9]+)/\1/p' "unrouted nets")
drc=$(field "$logs/5_2_route.log" 's/.*[Tt]otal number of violations[^0-9]*([0-9]+).*/\1/p' "router violations")

printf '%-12s %s\n' unit "$unit" cells "$cells" macros "$macros" "area um2" "$area" \
  utilisation "$utilisation %" "setup WC ps" "$setup" "hold BC ps" "$hold" \
  "router DRC" "$drc" unrouted "$unrouted"
awk -v s="$setup" -v h="$hold" -v d="$drc" -v u="$unrouted" \
  'BEGIN { exit !(s >= 0 && h >= 0 && d == 0 && u == 0) }' || { echo "$unit fails sign-off" >&2; exit 1; }
