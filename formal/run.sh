#!/bin/sh
# usage: formal/run.sh <build folder>
set -u
out=${1:?usage: formal/run.sh <build folder>}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

tasks="jfh_top:order_bmc jfh_top:order_cover jfh_gapbuf:owner_bmc jfh_gapbuf:owner_cover
jfh_recover:progress_bmc jfh_recover:progress_cover"

# every task runs in parallel
for entry in $tasks; do
  file=${entry%%:*}
  task=${entry#*:}
  (cd "$here" && sby -f -d "$out/${file}_$task" "$file.sby" "$task" \
    > "$out/${file}_$task.log" 2>&1) &
done
wait

# one line per property, and a failure for any task that did not pass
rc=0
for entry in $tasks; do
  file=${entry%%:*}
  task=${entry#*:}
  dir="$out/${file}_$task"
  status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null || echo ERROR)
  [ "$status" = PASS ] || rc=1
  python3 - "$dir" "$here/$file.sby" "$task" "$status" <<'PY'
import glob, re, sys
import xml.etree.ElementTree as et
run, config, task, status = sys.argv[1:]
mode, depth, engine = "", "", ""
for line in open(config):
    line = line.strip()
    key = re.match(r"(?:(\w+):\s*)?(mode|depth)\s+(\S+)", line)
    if key and key.group(1) in (None, task):
        if key.group(2) == "mode":
            mode = key.group(3)
        else:
            depth = key.group(3)
    eng = re.match(r"(?:(\w+):\s*)?(smtbmc|abc)\s+(.*)", line)
    if eng and eng.group(1) in (None, task):
        engine = eng.group(2) + " " + eng.group(3)
reach = "unbounded" if mode == "prove" else "depth " + (depth or "20")
reports = glob.glob(run + "/*.xml")
if not reports:
    print(f"{task:16} {'(task)':40} {status:8} {mode} {reach} {engine}")
    sys.exit(0)
for case in et.parse(reports[0]).getroot().iter("testcase"):
    name = case.get("id")
    kind = "COVER" if mode == "cover" else "ASSERT"
    if not name or case.get("type") != kind:
        continue
    failure = case.find("failure")
    if failure is not None:
        result = "FAIL"
        note = failure.get("message", "").split("Trace file: ")[-1] if "Trace" in failure.get(
            "message", "") else ""
    else:
        result = "PASS" if status == "PASS" else "UNKNOWN"
        note = ""
    print(f"{task:16} {name:40} {result:8} {mode} {reach} {engine} {note}".rstrip())
PY
done
exit $rc
