#!/usr/bin/env bash
# usage: run.sh OUTDIR [--find] [ID...]
# applies each mutant of mutants.tsv to a copy of the tree and runs the test that should catch it;
# with --find, tries the unit's candidate tests in turn and prints the first one that fails
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
shift
find=0
if [ "${1:-}" = --find ]; then
  find=1
  shift
fi
table=$root/dv/mutants/mutants.tsv
waived=$root/dv/mutants/waived.tsv

# candidate tests per unit, in the order --find tries them
candidates() {
  case $1 in
    gapbuf) echo "gapbuf:basic gapbuf:ports gapbuf:dr1 gapbuf:dr8 gapbuf:close_loss gapbuf:quota gapbuf:random dv:drain dv:bigfill" ;;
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
      make --no-print-directory -C "$copy/dv" "run-$name" TB_BUILD="$copy/build/tb" >"$log" 2>&1
      grep -qx "PASS $name" "$log"
      ;;
    gapbuf | arb)
      local tests=$name
      [ "$name" = all ] && tests=
      make --no-print-directory -C "$copy/dv/units/$suite" test OUT="$copy/build/units/$suite" \
        ${tests:+TESTS=$tests} SEEDS=1 PROOF_TESTS= >"$log" 2>&1
      ;;
    *)
      echo "unknown test $spec" >"$log"
      return 2
      ;;
  esac
}

apply() {
  local copy=$1 file=$2 line=$3 old=$4 new=$5
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[line - 1] != old:
    sys.exit("line %d of %s no longer holds the drawn text" % (line, path))
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
PY
}

killed=0
survived=0
broken=0
while IFS=$'\t' read -r id unit file line old new test; do
  [ "$id" = id ] && continue
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  # the committed tree, so work in progress never reaches a mutant
  git -C "$root" archive HEAD | tar -x -C "$copy"
  if ! apply "$copy" "$file" "$line" "$old" "$new"; then
    echo "GONE $id"
    broken=$((broken + 1))
    continue
  fi
  tests=$test
  [ $find -eq 1 ] && tests=$(candidates "$unit")
  verdict=SURVIVED
  for spec in $tests; do
    [ "$spec" = - ] && continue
    run_test "$copy" "$spec" "$copy/$(echo "$spec" | tr : _).log"
    rc=$?
    # a mutant that does not compile is no kill
    if [ -z "$(find "$copy/build" -type f -name 'Vjfh_*tb*' -perm -u+x 2>/dev/null)" ]; then
      verdict=NOBUILD
      break
    fi
    if [ $rc -ne 0 ]; then
      verdict="KILLED $spec"
      break
    fi
  done
  echo "$id $verdict"
  case $verdict in
    KILLED*) killed=$((killed + 1)) ;;
    NOBUILD) broken=$((broken + 1)) ;;
    *)
      if grep -q "^$id	" "$waived" 2>/dev/null; then
        echo "$id waived: $(grep "^$id	" "$waived" | cut -f2)"
      else
        survived=$((survived + 1))
      fi
      ;;
  esac
done <"$table"

echo "mutants: $killed killed, $survived survived, $broken not built or gone"
[ $survived -eq 0 ] && [ $broken -eq 0 ]
