#!/usr/bin/env bash
# runs every test suite, then checks its per-test verdicts against the known-failure list
set -uo pipefail
cd "$(dirname "$0")/.."
build=${BUILD:-build}
results=$build/results
mkdir -p "$results"
suites=(dv/regs dv/units/gapbuf dv/units/arb dv)
known=dv/known_failures.txt

passed=0
failed=0
expected=0
status=0
# the suites build and run side by side
for suite in "${suites[@]}"; do
  name=$(echo "$suite" | tr / _)
  if [ -f "$suite/Makefile" ]; then
    (
      make --no-print-directory -C "$suite" test >"$results/$name.log" 2>&1
      echo $? >"$results/$name.rc"
    ) &
  fi
done
wait

for suite in "${suites[@]}"; do
  name=$(echo "$suite" | tr / _)
  log=$results/$name.log
  if [ ! -f "$suite/Makefile" ]; then
    echo "FAIL $name: suite missing"
    failed=$((failed + 1))
    continue
  fi
  echo "suite $suite"
  rc=$(cat "$results/$name.rc" 2>/dev/null || echo 1)
  verdicts=$(grep -E '^(PASS|FAIL):? ' "$log" | sed -E 's/^(PASS|FAIL):? +([^ ]+).*/\1 \2/')
  if [ -z "$verdicts" ]; then
    echo "FAIL $name: no verdicts (exit $rc)"
    tail -20 "$log"
    failed=$((failed + 1))
    continue
  fi
  while read -r verdict test; do
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
    elif grep -qx -- "$test" <(cut -f1 "$known" 2>/dev/null); then
      echo "known failure: $test"
      expected=$((expected + 1))
    else
      echo "FAIL $test (see $log)"
      failed=$((failed + 1))
    fi
  done <<<"$verdicts"
  # a suite that failed without naming a failing test is a failure of its own
  if [ $rc -ne 0 ] && ! grep -qE '^FAIL' <<<"$verdicts"; then
    echo "FAIL $name: exit $rc"
    failed=$((failed + 1))
  fi
done

{
  echo "known failures: $expected (listed in the README)"
  echo "$passed passed, $failed failed"
} | tee "$results/summary.txt"
[ $failed -eq 0 ] || status=1
exit $status
