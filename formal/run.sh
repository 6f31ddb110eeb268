#!/bin/sh
# usage: formal/run.sh <build folder> [file:task ...]
set -u
out=${1:?usage: formal/run.sh <build folder> [file:task ...]}
shift
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
jobs=${FORMAL_JOBS:-3}
limit=${ABC_TIMEOUT:-1200}

# longest first, so the pool of solvers ends together
tasks=${*:-"jfh_top:life_bmc jfh_top:order_bmc jfh_top:skew_bmc jfh_recover:progress_bmc
jfh_gapbuf:owner_bmc jfh_gapbuf:owner_cover jfh_recover:progress_cover"}

# depths of the top harness runs, in steps from the first cycle of reset
depths="order_bmc=15 life_bmc=70 skew_bmc=60"

# sby builds the model of a top harness run, and abc checks it to the run's depth twice: the
# assertions joined into one output, which abc solves several times faster than one by one, and
# the scenarios, which are assertions that must fail, one by one so that abc reports the step of
# each; the scenario names sort after the others, so they are the last outputs of the model
for entry in $tasks; do
  echo "$entry"
done | xargs -P "$jobs" -I {} sh -c '
  file=${1%%:*}
  task=${1#*:}
  cd "$2" && sby -f -d "$3/${file}_$task" "$file.sby" "$task" > "$3/${file}_$task.log" 2>&1
  depth=$(echo "$4" | tr " " "\n" | sed -n "s/^$task=//p")
  if [ "$file" = jfh_top ] && [ -n "$depth" ] && cd "$3/${file}_$task"; then
    limit=$5
    echo "$depth" > abc.depth
    python3 -c "import json, sys
names = [n[0][1:] for n in json.load(open(sys.argv[1]))[\"asserts\"]]
scenes = sum(name.startswith(\"r_\") for name in names)
if all(name.startswith(\"r_\") for name in names[len(names) - scenes:]):
    print(len(names) - scenes, scenes)" model/design_aiger.ywa > abc.split
    read asserts scenes < abc.split
    start=$(date +%s)
    timeout "$limit" yosys-abc -c "read_aiger model/design_aiger.aig; fold; strash;
      cone -O 0 -R $asserts; orpos; bmc3 -F $depth -v" > abc_assert.log 2>&1
    echo $? $(($(date +%s) - start)) > abc_assert.rc
    if [ "$scenes" -gt 0 ]; then
      start=$(date +%s)
      timeout "$limit" yosys-abc -c "read_aiger model/design_aiger.aig; fold; strash;
        cone -O $asserts -R $scenes; bmc3 -a -F $depth -v" > abc_scene.log 2>&1
      echo $? $(($(date +%s) - start)) > abc_scene.rc
    fi
  fi
' sh {} "$here" "$out" "$depths" "$limit"

# one line per task or scenario, and a failure for any that did not pass or was not reached
rc=0
printf '%-12s %-40s %-6s %-6s %-12s %-14s %s\n' file task mode depth engine result seconds
for entry in $tasks; do
  file=${entry%%:*}
  task=${entry#*:}
  dir="$out/${file}_$task"
  case $task in
    order_bmc | life_bmc | skew_bmc)
      python3 - "$dir" "$task" "$here/../dv/known_failures.txt" <<'PY' || rc=1
import json, re, sys
run, task, known_file = sys.argv[1:]
# a run whose assertion failure is traced to the RTL is on the known-failure list with its reason
try:
    known = task in {line.split("\t")[0] for line in open(known_file) if line.strip()}
except OSError:
    known = False


def abc_run(name):
    # the log, whether abc ended by itself, and its wall time
    try:
        code, seconds = open(f"{run}/abc_{name}.rc").read().split()
        return open(f"{run}/abc_{name}.log").read(), code == "0", seconds
    except (OSError, ValueError):
        return "", False, "?"


def complete(log, depth, solved, outputs):
    # abc checked the last step, or found every output failing before it
    steps = [int(step) for step in re.findall(r"^ *(\d+) [+.-] :", log, re.M)]
    return (steps and max(steps) + 1 >= depth) or solved == outputs


try:
    depth = int(open(run + "/abc.depth").read())
    names = [n[0].lstrip("\\") for n in json.load(open(run + "/model/design_aiger.ywa"))["asserts"]]
except (OSError, ValueError):
    print(f"{'jfh_top':12} {task:40} {'bmc':6} {'-':6} {'abc bmc3':12} ERROR")
    sys.exit(1)
asserts = [name for name in names if not name.startswith("r_")]
scenes = [name for name in names if name.startswith("r_")]
try:
    split = open(run + "/abc.split").read().split()
except OSError:
    split = []
if not asserts or split != [str(len(asserts)), str(len(scenes))]:
    print(f"{'jfh_top':12} {task:40} {'bmc':6} {depth:<6} {'abc bmc3':12} ERROR")
    sys.exit(1)
failed = False
try:
    built = re.search(r"Elapsed clock time.*\((\d+)\)", open(run + "/logfile.txt").read())[1]
except (OSError, TypeError):
    built = "?"
print(f"{'jfh_top':12} {task + ' model':40} {'-':6} {'-':6} {'sby':12} {'BUILT':14} {built}")

log, ended, seconds = abc_run("assert")
hit = re.search(r"Output 0 (?:of miter .* )?was asserted in frame (\d+)", log)
if hit:
    result = f"KNOWN_FAIL@{hit[1]}" if known else f"FAIL@{hit[1]}"
elif ended and complete(log, depth, 0, 1):
    result = "PASS"
else:
    result = "UNKNOWN"
failed |= not (result == "PASS" or (hit and known))
# a failure of the joined output names no assertion, so it gets one line for all of them
for name in [f"{len(asserts)} assertions"] if hit else asserts:
    print(f"{'jfh_top':12} {task + ' ' + name:40} {'bmc':6} {depth:<6} {'abc bmc3':12} "
          f"{result:14} {seconds}")

log, ended, seconds = abc_run("scene")
hits = {int(output): int(frame)
        for output, frame in re.findall(r"Output (\d+) was asserted in frame (\d+)", log)}
done = ended and complete(log, depth, len(hits), len(scenes))
for index, name in enumerate(scenes):
    if index in hits:
        result = f"REACHED@{hits[index]}"
    else:
        result = "NOT_REACHED" if done else "UNKNOWN"
        failed = True
    print(f"{'jfh_top':12} {task + ' ' + name:40} {'cover':6} {depth:<6} {'abc bmc3 -a':12} "
          f"{result:14} {seconds}")
sys.exit(1 if failed else 0)
PY
      ;;
    *)
      status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null || echo ERROR)
      [ "$status" = PASS ] || rc=1
      mode=$(sed -n 's/^mode //p' "$dir/config.sby" 2>/dev/null)
      depth=$(sed -n 's/^depth //p' "$dir/config.sby" 2>/dev/null)
      engine=$(grep -A1 '^\[engines\]' "$dir/config.sby" 2>/dev/null | tail -1)
      seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" 2>/dev/null)
      printf '%-12s %-40s %-6s %-6s %-12s %-14s %s\n' "$file" "$task" "$mode" "${depth:--}" \
        "$engine" "$status" "${seconds:-?}"
      ;;
  esac
done
exit $rc
