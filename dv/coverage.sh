#!/usr/bin/env bash
# usage: coverage.sh OUTDIR [DATABASE_DIR...]
# merges the coverage databases of the last make test COVERAGE=1 with verilator_coverage and
# reports line, branch and toggle coverage of rtl/ per unit, the lines and branch points not
# reached, and the cover bins
set -uo pipefail
cd "$(dirname "$0")/.."
out=$(mkdir -p "$1" && cd "$1" && pwd) || exit 1
shift
build=${BUILD:-build}
units="line_rx arb gapbuf recover req_tx out csr"
target=90
exclusions=dv/coverage_exclusions.tsv
status=0

for tool in verilator_coverage lcov python3; do
  if ! command -v $tool >/dev/null 2>&1; then
    echo "FAIL coverage: $tool not found"
    exit 1
  fi
done
if [ ! -f "$exclusions" ]; then
  echo "FAIL coverage: $exclusions not found"
  exit 1
fi

# the databases come from make test run with COVERAGE=1, or from the folders given
dirs="$*"
[ -n "$dirs" ] || dirs="$build/tb/cov $build/units/gapbuf/cov $build/units/arb/cov"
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
verilator_coverage --filter-type line --write-info "$out/line.info" "$out/merged.dat" || exit 1
lcov -q --rc branch_coverage=1 --ignore-errors unused,empty --extract "$out/line.info" '*rtl/*' \
  -o "$out/rtl_line.info" >/dev/null || exit 1

# Verilator keeps a branch point per module copy and instance, and the unit and top builds
# copy modules differently. A point is therefore keyed by file, line, column and arm, and is
# hit when any copy in any build took it.
python3 - "$out" <<'PY' || exit 1
import collections, re, sys
out = sys.argv[1]
branches = collections.Counter()
toggles = collections.Counter()
bins = collections.Counter()
for line in open(out + "/merged.dat", encoding="latin-1"):
    match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
    if not match:
        continue
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
    count = int(match.group(2))
    kind = fields.get("t")
    source = re.sub(r"^.*?(rtl/)", r"\1", fields.get("f", ""))
    if kind == "covergroup":
        bins[fields["h"]] += count
    elif not source.startswith("rtl/"):
        continue
    elif kind == "branch":
        branches[(source, int(fields["l"]), int(fields["n"]), fields["o"])] += count
    elif kind == "toggle":
        toggles[(source, int(fields["l"]), int(fields["n"]), fields.get("o", ""))] += count
with open(out + "/rtl_branch.info", "w") as info:
    for source in sorted({key[0] for key in branches}):
        points = sorted(key for key in branches if key[0] == source)
        info.write("TN:union\nSF:%s\n" % source)
        for number in sorted({key[1] for key in points}):
            info.write("DA:%d,%d\n" % (number, max(branches[key] for key in points if key[1] == number)))
        for key in points:
            info.write("BRDA:%d,%d,%s,%d\n" % (key[1], key[2], key[3], branches[key]))
        info.write("BRF:%d\nBRH:%d\nend_of_record\n" % (
            len(points), sum(1 for key in points if branches[key] > 0)))
with open(out + "/toggle.txt", "w") as report:
    for source, number, column, name in sorted(toggles):
        report.write("%s %d %d %s %d\n" % (source, number, column, name,
                                           toggles[(source, number, column, name)]))
with open(out + "/bins.txt", "w") as report:
    for name in sorted(bins):
        report.write("%s %d\n" % (name, bins[name]))
PY

# lines come from DA records, branches from BRDA records
summary() {
  local info=$1 kind=$2
  lcov --rc branch_coverage=1 --ignore-errors empty --summary "$info" 2>/dev/null |
    awk -v kind="$kind" 'index($1, kind".") == 1 { print $2, $3, $5 }' | tr -d '(%'
}

# toggle points, one per signal bit and direction
toggle_summary() {
  awk -v pattern="$1" '$1 ~ pattern { total++; if ($NF > 0) hit++ }
    END { if (total) printf "%.1f %d %d\n", 100 * hit / total, hit, total }' "$out/toggle.txt"
}

report=$out/report.txt
{
  printf '%-10s %22s %22s %22s\n' unit lines branches toggles
  for unit in $units all; do
    pattern="*rtl/jfh_${unit}*.sv"
    regex="^rtl/jfh_${unit}"
    if [ "$unit" = all ]; then
      pattern='*rtl/*.sv'
      regex='^rtl/'
    fi
    row=$unit
    for type in line branch; do
      lcov -q --rc branch_coverage=1 --ignore-errors unused,empty --extract "$out/rtl_$type.info" \
        "$pattern" -o "$out/${unit}_$type.info" >/dev/null 2>&1
      field=lines
      [ "$type" = line ] || field=branches
      figure=$(summary "$out/${unit}_$type.info" "$field")
      [ -n "$figure" ] || figure="none"
      row="$row|$figure"
    done
    figure=$(toggle_summary "$regex")
    [ -n "$figure" ] || figure="not measured"
    row="$row|$figure"
    echo "$row" | awk -F'|' '{ printf "%-10s %22s %22s %22s\n", $1, $2, $3, $4 }'
  done
} | tee "$report"

# the line and branch target applies to rtl/ as a whole
read -r line_pct _ < <(summary "$out/all_line.info" lines)
read -r branch_pct _ < <(summary "$out/all_branch.info" branches)
number='^[0-9]+(\.[0-9]+)?$'
if ! [[ "${line_pct:-}" =~ $number && "${branch_pct:-}" =~ $number ]]; then
  echo "FAIL coverage: no line or branch figure for rtl/"
  exit 1
fi
for pair in "lines $line_pct" "branches $branch_pct"; do
  set -- $pair
  if awk -v value="$2" -v target=$target 'BEGIN { exit !(value >= target) }'; then
    echo "coverage $1: $2 % (target $target %) met"
  else
    echo "FAIL coverage $1: $2 % (target $target %) missed"
    status=1
  fi
done

# lines and branch points never reached, by file
awk -F'[:,]' -v branch_info="$out/rtl_branch.info" '
  /^SF:/ { file = $2; sub(".*/rtl/", "rtl/", file) }
  FILENAME != branch_info && /^DA:/ && $3 == 0 { print file ":" $2 " line" }
  FILENAME == branch_info && /^BRDA:/ && ($5 == 0 || $5 == "-") { print file ":" $2 " branch " $4 }
' "$out/rtl_line.info" "$out/rtl_branch.info" | sort -t: -k1,1 -k2,2n -u >"$out/uncovered.txt"
echo "not reached: $(wc -l <"$out/uncovered.txt") lines and branch points, listed in $out/uncovered.txt"

# every cover bin is hit or excluded with its reason, and every exclusion names a bin not hit
bins=$out/bins.txt
if [ ! -s "$bins" ]; then
  echo "FAIL coverage: no cover bins found"
  exit 1
fi
python3 - "$bins" "$exclusions" <<'PY' || status=1
import sys
counts = {}
for line in open(sys.argv[1]):
    name, count = line.rsplit(None, 1)
    counts[name] = int(count)
excluded = {}
failed = False
for number, line in enumerate(open(sys.argv[2]), 1):
    if not line.strip() or line.startswith("#"):
        continue
    name, _, reason = line.rstrip("\n").partition("\t")
    if not reason.strip():
        print("FAIL coverage: exclusion of %s on line %d gives no reason" % (name, number))
        failed = True
    excluded[name] = reason
hit = sum(1 for name in counts if counts[name] > 0)
print("cover bins: %d of %d hit, %d excluded" % (hit, len(counts), len(excluded)))
for name in sorted(counts):
    if counts[name] > 0 and name in excluded:
        print("FAIL coverage: excluded bin %s was hit %d times" % (name, counts[name]))
        failed = True
    elif counts[name] == 0 and name in excluded:
        print("  excluded: %s (%s)" % (name, excluded[name]))
    elif counts[name] == 0:
        print("FAIL coverage: bin %s not hit" % name)
        failed = True
for name in sorted(set(excluded) - set(counts)):
    print("FAIL coverage: excluded bin %s is not in the databases" % name)
    failed = True
sys.exit(1 if failed else 0)
PY
exit $status
