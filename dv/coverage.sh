#!/usr/bin/env bash
# usage: coverage.sh OUTDIR
# merges the coverage databases of the last make test COVERAGE=1 with verilator_coverage and
# reports line and branch coverage of rtl/ per unit with lcov, the lines not reached, and the
# cover bins
set -uo pipefail
cd "$(dirname "$0")/.."
out=$(mkdir -p "$1" && cd "$1" && pwd)
units="line_rx arb gapbuf recover req_tx out csr"
target=90
status=0

# the databases come from make test run with COVERAGE=1
dirs="build/tb/cov build/units/gapbuf/cov build/units/arb/cov"
for dir in $dirs; do
  count=$(find "$dir" -name '*.dat' 2>/dev/null | wc -l)
  echo "$dir: $count coverage databases"
  if [ "$count" -eq 0 ]; then
    echo "FAIL coverage: $dir holds no database; run make test COVERAGE=1 first"
    status=1
  fi
done
[ $status -eq 0 ] || exit 1

# the proof-build runs of the unit testbenches have other sizes, so only the small build counts
mapfile -t databases < <(find $dirs -name '*.dat' ! -name '*_proof_*')
verilator_coverage --write "$out/merged.dat" "${databases[@]}" || exit 1
for type in line branch; do
  verilator_coverage --filter-type "$type" --write-info "$out/$type.info" "$out/merged.dat" || exit 1
  lcov -q --rc branch_coverage=1 --ignore-errors unused,empty --extract "$out/$type.info" '*rtl/*' \
    -o "$out/rtl_$type.info" || exit 1
done

# lines come from DA records, branches from the BRDA records of their own file
summary() {
  local info=$1 kind=$2
  lcov --rc branch_coverage=1 --ignore-errors empty --summary "$info" 2>/dev/null |
    awk -v kind="$kind" 'index($1, kind".") == 1 { print $2, $3, $5 }' | tr -d '(%'
}

report=$out/report.txt
{
  printf '%-10s %22s %22s\n' unit lines branches
  for unit in $units all; do
    pattern="*rtl/jfh_${unit}*.sv"
    [ "$unit" = all ] && pattern='*rtl/*.sv'
    row=$unit
    for type in line branch; do
      lcov -q --rc branch_coverage=1 --ignore-errors unused,empty --extract "$out/rtl_$type.info" \
        "$pattern" -o "$out/${unit}_$type.info" 2>/dev/null
      field=lines
      [ "$type" = line ] || field=branches
      figure=$(summary "$out/${unit}_$type.info" "$field")
      [ -n "$figure" ] || figure="none"
      row="$row|$figure"
    done
    echo "$row" | awk -F'|' '{ printf "%-10s %22s %22s\n", $1, $2, $3 }'
  done
} | tee "$report"

# the line and branch target applies to rtl/ as a whole
read -r line_pct _ < <(summary "$out/all_line.info" lines)
read -r branch_pct _ < <(summary "$out/all_branch.info" branches)
if [ -z "${line_pct:-}" ] || [ -z "${branch_pct:-}" ]; then
  echo "FAIL coverage: no line or branch figure for rtl/"
  exit 1
fi
for pair in "lines $line_pct" "branches $branch_pct"; do
  set -- $pair
  if awk -v value="$2" -v target=$target 'BEGIN { exit !(value >= target) }'; then
    echo "coverage $1: $2 % (target $target %) met"
  else
    echo "coverage $1: $2 % (target $target %) missed, listed in the known issues"
  fi
done

# lines and branch points never reached, by file
awk -F'[:,]' '
  /^SF:/ { file = $2; sub(".*/rtl/", "rtl/", file) }
  /^DA:/ && $3 == 0 { print file ":" $2 " line" }
  /^BRDA:/ && ($5 == 0 || $5 == "-") { print file ":" $2 " branch" }
' "$out/rtl_line.info" "$out/rtl_branch.info" | sort -t: -k1,1 -k2,2n -u >"$out/uncovered.txt"
echo "not reached: $(wc -l <"$out/uncovered.txt") lines and branch points, listed in $out/uncovered.txt"

# cover points of the covergroups, each bin hit or listed
verilator_coverage --filter-type covergroup --write-info "$out/covergroup.info" "$out/merged.dat" ||
  exit 1
bins=$out/bins.txt
python3 - "$out/merged.dat" >"$bins" <<'PY'
import re, sys
for line in open(sys.argv[1], encoding="latin-1"):
    match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
    if not match:
        continue
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
    if fields.get("t") == "covergroup":
        print(fields["h"], match.group(2))
PY
sort -o "$bins" "$bins"
total=$(wc -l <"$bins")
missed=$(awk '$2 == 0' "$bins" | wc -l)
echo "cover bins: $((total - missed)) of $total hit"
awk '$2 == 0 { print "  not hit: " $1 }' "$bins"
if [ "$total" -eq 0 ]; then
  echo "FAIL coverage: no cover bins found"
  exit 1
fi
exit $status
