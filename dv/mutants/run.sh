#!/usr/bin/env bash
# usage: run.sh OUTDIR [--find | --tests "SUITE:TEST ..."] [ID...]
# applies each mutant of mutants.tsv to a copy of the committed tree and runs the test that should
# catch it; with --find, tries the unit's candidate tests in turn and reports the first that fails,
# and with --tests, tries the tests given
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
shift
find=0
given=
if [ "${1:-}" = --find ]; then
  find=1
  shift
elif [ "${1:-}" = --tests ]; then
  find=1
  given=$2
  shift 2
fi
table=$root/dv/mutants/mutants.tsv
waived=$root/dv/mutants/waived.tsv
known=$root/dv/known_failures.txt
jobs=${JOBS:-$(nproc)}
# the tree to mutate, the last commit unless REV names another (such as one from git stash create)
rev=${REV:-HEAD}

# candidate tests per unit, in the order --find tries them
candidates() {
  case $1 in
    gapbuf) echo "dv:drain dv:bigfill dv:lost dv:buffer_quota dv:review_sr5 gapbuf:basic gapbuf:ports gapbuf:quota" ;;
    arb) echo "dv:basic dv:abort dv:abortbuf dv:straddle dv:sametime dv:skew dv:heartbeat dv:session dv:lost arb:all" ;;
    *) echo "dv:basic dv:errors dv:pairs dv:abort dv:heartbeat dv:recover dv:lost dv:reqlat dv:registers dv:session dv:drain" ;;
  esac
}

# runs one test in a mutated copy; exit 0 when the test passes
run_test() {
  local copy=$1 spec=$2 log=$3
  local suite=${spec%%:*} name=${spec#*:}
  case $suite in
    dv)
      make --no-print-directory -C "$copy/dv" "run-$name" TB_BUILD="$copy/build/tb" JOBS=1 COVERAGE=0 CXX_OPT=-O0 >"$log" 2>&1
      grep -qx "PASS $name" "$log"
      ;;
    gapbuf | arb)
      local tests=$name
      [ "$name" = all ] && tests=
      make --no-print-directory -C "$copy/dv/units/$suite" test OUT="$copy/build/units/$suite" JOBS=1 COVERAGE=0 \
        ${tests:+TESTS=$tests} SEEDS=1 PROOF_TESTS= >"$log" 2>&1
      ;;
    *)
      echo "unknown test $spec" >"$log"
      return 2
      ;;
  esac
}

# the drawn line, or the nearest line that still holds its text after edits moved it
apply() {
  local copy=$1 file=$2 line=$3 old=$4 new=$5
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    lines = open(path).read().split("\n")
except OSError:
    sys.exit("%s is gone" % path)
if not (line <= len(lines) and lines[line - 1] == old):
    places = [index for index, text in enumerate(lines, 1) if text == old]
    if not places:
        sys.exit("the drawn text of line %d of %s is gone" % (line, path))
    line = min(places, key=lambda place: abs(place - line))
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
PY
}

# tests named in the known-failure list fail on the design itself, so they catch nothing
is_known() {
  cut -f1 "$known" 2>/dev/null | grep -qx -- "${1#*:}"
}

# one mutant, verdict written to OUTDIR/ID.verdict
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy=$out/$id verdict tests spec rc
  rm -rf "$copy"
  mkdir -p "$copy"
  git -C "$root" archive "$rev" | tar -x -C "$copy"
  if ! apply "$copy" "$file" "$line" "$old" "$new" 2>"$copy/apply.log"; then
    echo "GONE" >"$out/$id.verdict"
    return
  fi
  tests=$test
  [ $find -eq 1 ] && tests=${given:-$(candidates "$unit")}
  # a row whose catching test has not been found yet is reported, not run
  if [ "$tests" = - ]; then
    echo "NOTRUN no catching test recorded" >"$out/$id.verdict"
    return
  fi
  verdict=SURVIVED
  for spec in $tests; do
    if is_known "$spec"; then
      [ $find -eq 1 ] && continue
      verdict="NOTRUN $spec"
      break
    fi
    run_test "$copy" "$spec" "$copy/$(echo "$spec" | tr : _).log"
    rc=$?
    # a mutant that does not compile is no kill
    if [ -z "$(find "$copy/build" -type f -name 'Vjfh_*tb*' -perm -u+x 2>/dev/null)" ]; then
      verdict=NOBUILD
      break
    fi
    # a wall-clock time-out or a crash leaves neither a verdict line nor a fired assertion,
    # and that is no kill
    if [ "${spec%%:*}" = dv ] && [ $rc -ne 0 ] &&
      ! grep -q -e "^TEST ${spec#*:} " -e "%Error" "$copy/build/tb/logs/${spec#*:}.log" 2>/dev/null; then
      verdict="NOVERDICT $spec"
      break
    fi
    if [ $rc -ne 0 ]; then
      verdict="KILLED $spec"
      break
    fi
  done
  echo "$verdict" >"$out/$id.verdict"
  # keep the logs, drop the copy's build
  rm -rf "$copy/build/tb/small" "$copy/build/units"
}

ids=()
while IFS=$'\t' read -r id unit file line old new test; do
  [ "$id" = id ] && continue
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  ids+=("$id")
  rm -f "$out/$id.verdict"
  run_one "$id" "$unit" "$file" "$line" "$old" "$new" "$test" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
done <"$table"
wait

killed=0
waived_rows=0
survived=0
broken=0
notrun=0
for id in "${ids[@]}"; do
  verdict=$(cat "$out/$id.verdict" 2>/dev/null || echo "NOVERDICT")
  echo "$id $verdict"
  if [[ $verdict != KILLED* ]] && grep -q "^$id	" "$waived" 2>/dev/null; then
    echo "$id waived: $(grep "^$id	" "$waived" | cut -f2)"
    waived_rows=$((waived_rows + 1))
    continue
  fi
  case $verdict in
    KILLED*) killed=$((killed + 1)) ;;
    GONE | NOBUILD) broken=$((broken + 1)) ;;
    "NOTRUN no catching test recorded") survived=$((survived + 1)) ;;
    NOTRUN*) notrun=$((notrun + 1)) ;;
    *) survived=$((survived + 1)) ;;
  esac
done

echo "mutants: $killed killed, $waived_rows waived," \
  "$survived survived or undecided, $broken not built or gone," \
  "$notrun not run (their test is a known failure)"
# a row that does not build or whose line is gone must leave the table
[ $survived -eq 0 ] && [ $broken -eq 0 ]
