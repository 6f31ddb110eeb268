#!/usr/bin/env bash
# usage: equiv.sh OUTDIR ID MODULE BUILD [NAME=VALUE...]
# checks with eqy that mutant ID leaves MODULE of build BUILD (large, small or proof), with the
# parameters given as in its instance there, equivalent to the committed design; exits 0 only
# when eqy proves every partition equivalent
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
id=$2
module=$3
build=$4
shift 4
params=
for param in "$@"; do
  params="$params -G $param"
done
rev=${REV:-HEAD}
work=$out/$id-$module-$build
[ $# -eq 0 ] || work=$work$(printf -- '-%s' "$@")

rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
git -C "$root" archive "$rev" rtl dv/models | tar -x -C "$work/gold"
git -C "$root" archive "$rev" rtl dv/models | tar -x -C "$work/gate"
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || {
  echo "no mutant $id"
  exit 2
}
IFS=$'\t' read -r _ _ file line old new _ <<<"$row"

# the same line search as run.sh
python3 - "$work/gate/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if not (line <= len(lines) and lines[line - 1] == old):
    places = [index for index, text in enumerate(lines, 1) if text == old]
    if not places:
        sys.exit("the drawn text of line %d of %s is gone" % (line, path))
    line = min(places, key=lambda place: abs(place - line))
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
PY

# the signal that the mutated line assigns
target=$(python3 - "$new" <<'PY'
import re, sys
match = re.match(r"\s*(?:assign\s+)?([A-Za-z_]\w*)", sys.argv[1])
print(match.group(1) if match else "")
PY
)

cat >"$work/$id.eqy" <<EOF
# the RAM macros stay black boxes on both sides
[gold]
read_verilog -sv -lib $work/gold/dv/models/fakeram7_256x256.sv $work/gold/dv/models/fakeregfile_128x64.sv
read_slang -f $work/gold/rtl/jfh_$build.f --top $module$params
prep -top $module
memory_map

[gate]
read_verilog -sv -lib $work/gate/dv/models/fakeram7_256x256.sv $work/gate/dv/models/fakeregfile_128x64.sv
read_slang -f $work/gate/rtl/jfh_$build.f --top $module$params
prep -top $module
memory_map

# the mutated signal itself differs, so it is compared only through the ports and registers
# it feeds
[match *]
gold-nomatch $target
gate-nomatch $target

[strategy sat]
use sat
depth 5
EOF

# the file lists name rtl/ relative to the tree
cd "$work/gold" && sed -i "s|^rtl/|$work/gold/rtl/|" rtl/jfh_$build.f
cd "$work/gate" && sed -i "s|^rtl/|$work/gate/rtl/|" rtl/jfh_$build.f
cd "$work"
eqy -f -j "${JOBS:-1}" -d "$work/run" "$work/$id.eqy" >"$work/eqy.log" 2>&1 || true
tail -5 "$work/eqy.log"
grep -q "Successfully proved designs equivalent" "$work/eqy.log"
