#!/usr/bin/env bash
# usage: seeds.sh OUT TESTBENCH PREFIX BUILD:TEST...
# runs each test at seeds 1 to UNIT_SEEDS, SEED_JOBS at a time, and writes OUT/seeds/summary.txt
set -uo pipefail
out=$1
testbench=$2
prefix=$3
shift 3
rm -rf "$out/seeds"
mkdir -p "$out/seeds"
export out testbench prefix

# one run per line: build, test, seed
for spec in "$@"; do
  for seed in $(seq "${UNIT_SEEDS:-200}"); do echo "${spec%%:*} ${spec#*:} $seed"; done
done | xargs -P "${SEED_JOBS:-3}" -L 1 bash -c '
  name=${prefix}_$([ "$0" = proof ] && echo proof_)$1_s$2
  log=$out/seeds/$name.log
  "$out/$0/$testbench" +verilator+rand+reset+2 +verilator+seed+7 +TEST=$1 +SEED=$2 \
    +NAME=$name >"$log" 2>&1
  verdict=FAIL
  grep -qx "PASS $name" "$log" && ! grep -q "Assertion failed" "$log" && verdict=PASS
  echo "$0:$1 $2 $verdict" >"$log.verdict"'

# summary per test
for spec in "$@"; do
  name=${prefix}_$([ "${spec%%:*}" = proof ] && echo proof_)${spec#*:}
  verdicts=$(cat "$out"/seeds/*.verdict | grep "^$spec ")
  passed=$(grep -c ' PASS$' <<<"$verdicts")
  failing=$(grep ' FAIL$' <<<"$verdicts" | cut -d' ' -f2 | sort -n | tr '\n' ' ')
  echo "$name: $((passed + $(wc -w <<<"$failing"))) seeds, $passed passed," \
    "$(wc -w <<<"$failing") failed, failing seeds: ${failing:-none}"
done >"$out/seeds/summary.txt"
cat "$out/seeds/summary.txt"
[ "$(grep -c " ${UNIT_SEEDS:-200} seeds, ${UNIT_SEEDS:-200} passed" "$out/seeds/summary.txt")" -eq $# ]
