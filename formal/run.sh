#!/bin/sh
# usage: formal/run.sh <build folder> [file:task ...]
set -u
out=${1:?usage: formal/run.sh <build folder> [file:task ...]}
shift
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
jobs=${FORMAL_JOBS:-3}
scene_depth=${SCENE_DEPTH:-15}

tasks=${*:-"jfh_top:scenes jfh_top:order_bmc jfh_gapbuf:owner_bmc jfh_gapbuf:owner_cover
jfh_recover:progress_bmc jfh_recover:progress_cover"}

# the scenarios are failing assertions on one model of the top harness, and abc reports the
# frame at which it reaches each of them
scenes=0
others=""
for entry in $tasks; do
  if [ "$entry" = jfh_top:scenes ]; then
    scenes=1
  else
    others="$others $entry"
  fi
done

if [ $scenes = 1 ]; then
  (
    cd "$here" && sby -f -d "$out/jfh_top_scenes" jfh_top.sby scenes \
      > "$out/jfh_top_scenes.log" 2>&1
    cd "$out/jfh_top_scenes" && timeout 1200 yosys-abc -c "read_aiger model/design_aiger.aig;
      fold; strash; bmc3 -a -F $scene_depth -v" > scenes_abc.log 2>&1
    echo $? > scenes_abc.rc
  ) &
  [ "$jobs" -gt 1 ] && jobs=$((jobs - 1))
fi

# the other tasks, at most $jobs solvers at once
for entry in $others; do
  echo "$entry"
done | xargs -P "$jobs" -I {} sh -c '
  file=${1%%:*}
  task=${1#*:}
  cd "$2" && sby -f -d "$3/${file}_$task" "$file.sby" "$task" > "$3/${file}_$task.log" 2>&1
' sh {} "$here" "$out"
wait

# one line per task and a failure for any task that did not pass
rc=0
printf '%-12s %-26s %-6s %-6s %-18s %-12s %s\n' file task mode depth engine result seconds
for entry in $others; do
  file=${entry%%:*}
  task=${entry#*:}
  dir="$out/${file}_$task"
  status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null || echo ERROR)
  [ "$status" = PASS ] || rc=1
  mode=$(sed -n 's/^mode //p' "$dir/config.sby" 2>/dev/null)
  depth=$(sed -n 's/^depth //p' "$dir/config.sby" 2>/dev/null)
  engine=$(grep -A1 '^\[engines\]' "$dir/config.sby" 2>/dev/null | tail -1)
  seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" 2>/dev/null)
  printf '%-12s %-26s %-6s %-6s %-18s %-12s %s\n' "$file" "$task" "$mode" "${depth:--}" \
    "$engine" "$status" "${seconds:-?}"
done

# one line per scenario, which passes when it is reached, and a failure for any other
# assertion that abc found
if [ $scenes = 1 ]; then
  python3 - "$out/jfh_top_scenes" "$scene_depth" "$here/known_unreached.txt" <<'PY' || rc=1
import json, re, sys
run, depth, known_file = sys.argv[1:]
# scenarios not reached at this depth are listed with their reason and reported, not failed
known = {line.split("\t")[0] for line in open(known_file) if line.strip()}
try:
    names = [n[0].lstrip("\\") for n in json.load(open(run + "/model/design_aiger.ywa"))["asserts"]]
    log = open(run + "/scenes_abc.log").read()
    done = open(run + "/scenes_abc.rc").read().strip() == "0"
except OSError:
    print(f"{'jfh_top':12} {'scenes':26} {'bmc':6} {depth:6} {'abc bmc3 -a':18} ERROR")
    sys.exit(1)
hits = re.findall(r"Output (\d+) was asserted in frame (\d+)", log)
frames = {names[int(output)]: int(frame) for output, frame in hits}
seconds = re.findall(r"([0-9.]+) sec", log)
failed = False
for name in names:
    if name in frames:
        result = ("REACHED@" if name.startswith("r_") else "FAIL@") + str(frames[name])
        failed |= not name.startswith("r_")
    elif not done:
        result = "UNKNOWN"
        failed = True
    else:
        result = "NOT_REACHED" if name.startswith("r_") else "PASS"
        if name in known:
            result = "NOT_REACHED (known)"
        failed |= name.startswith("r_") and name not in known
    print(f"{'jfh_top':12} {name:26} {'bmc':6} {depth:6} {'abc bmc3 -a':18} {result:12} "
          f"{seconds[-1] if seconds else '?'}")
sys.exit(1 if failed else 0)
PY
fi
exit $rc
