#!/usr/bin/env bash
# Check the protocol models with rumur. Usage: model/run.sh [build-dir] [threads]
set -euo pipefail
cd "$(dirname "$0")/.."
out="${1:-build/model}"
threads="${2:-2}"
mkdir -p "$out"
command -v rumur >/dev/null || { echo "rumur not found (Debian package rumur)"; exit 1; }

# the feed model runs once per publisher plan, each with its own cover points
feed=model/jfh_feed.m
sed -e 's/^  QMAX: 1; /  QMAX: 0; /' -e '/^ *cover "holes:/d' -e '/^ *cover "third:/d' \
  -e '/^ *cover "refusal:/d' -e '/^ *cover "disable:/d' -e '/^ *cover "session: refused/d' \
  -e '/^ *cover "session: gap of a hole/d' -e '/^ *cover "live head fill/d' \
  -e '/^ *cover "head fill past N/d' "$feed" > "$out/jfh_feed_session.m"
sed -e 's/^  PLAN: 1; /  PLAN: 2; /' -e 's/^  HD: 2; /  HD: 1; /' -e 's/^  QMAX: 1; /  QMAX: 0; /' \
  -e 's/^  RMAX: 2; /  RMAX: 1; /' \
  -e '/^ *cover "session:/d' -e '/^ *cover "heartbeat:/d' -e '/^ *cover "third:/d' \
  -e '/^ *cover "refusal:/d' -e '/^ *cover "disable:/d' -e '/^ *cover "live head fill/d' \
  -e '/^ *cover "head fill past N/d' "$feed" > "$out/jfh_feed_holes.m"
sed -e 's/^  PLAN: 1; /  PLAN: 3; /' -e 's/^  PLEN: 5; /  PLEN: 4; /' -e '/^ *cover "holes:/d' \
  -e '/^ *cover "heartbeat:/d' -e '/^ *cover "locks:/d' -e '/^ *cover "disable:/d' \
  -e '/^ *cover "refusal: hole/d' -e '/^ *cover "refusal: refused frame opens/d' \
  -e '/^ *cover "live head fill/d' -e '/^ *cover "head fill past N/d' "$feed" > "$out/jfh_feed_epochs.m"
sed -e 's/^  PLAN: 1; /  PLAN: 4; /' -e 's/^  PLEN: 5; /  PLEN: 3; /' -e 's/^  QMAX: 1; /  QMAX: 2; /' \
  -e 's/^  DISABLE: 0; /  DISABLE: 1; /' -e '/^ *cover "session:/d' -e '/^ *cover "third:/d' \
  "$feed" > "$out/jfh_feed_framing.m"

# the pipeline model runs once per plan
pipe=model/jfh_feedtab_pipe.m
sed -e '/^ *cover "hole report/d' -e '/^ *cover "in-order frame waits/d' \
  -e '/^ *cover "cut-through after a GAP/d' -e '/^ *cover "GAP record handed/d' \
  "$pipe" > "$out/jfh_feedtab_pipe.m"
sed -e 's/^  PLAN: 1; /  PLAN: 2; /' -e 's/^  DXN: 1; /  DXN: 2; /' \
  -e '/^ *cover "in-order frame waits/d' -e '/^ *cover "cut-through after a GAP/d' \
  -e '/^ *cover "GAP record handed/d' -e '/^ *cover "both lines decided/d' \
  -e '/^ *cover "fill of the tail frame/d' "$pipe" > "$out/jfh_feedtab_report.m"
sed -e 's/^  PLAN: 1; /  PLAN: 3; /' -e 's/^  DXN: 1; /  DXN: 2; /' -e '/^ *cover "hole report/d' \
  -e '/^ *cover "fill of the tail frame/d' "$pipe" > "$out/jfh_feedtab_loss.m"

status=0
# the pipeline model has a step in which nothing happens, so only its safety properties are checked
for spec in "jfh_feed_session:stuck" "jfh_feed_holes:stuck" "jfh_feed_epochs:stuck" \
  "jfh_feed_framing:stuck" "jfh_feedtab_pipe:off" "jfh_feedtab_report:off" "jfh_feedtab_loss:off"; do
  name="${spec%%:*}"
  deadlock="${spec##*:}"
  rumur --quiet --threads "$threads" --deadlock-detection "$deadlock" --output "$out/$name.c" \
    "$out/$name.m"
  gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  start=$(date +%s)
  if /usr/bin/time -f "%U" -o "$out/$name.cpu" "$out/$name" > "$out/$name.log" 2>&1; then
    result=passed
  else
    result=failed
    status=1
  fi
  end=$(date +%s)
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$out/$name.log" | tail -1)
  echo "$name: $result, $states, $((end - start)) s, $(tail -1 "$out/$name.cpu") s of CPU"
done
exit $status
