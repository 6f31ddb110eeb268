#!/usr/bin/env python3
"""Prints the sign-off figures of one finished layout and fails on a missing report or section.

report.py <output folder> <unit>
"""
import json
import os
import re
import subprocess
import sys
from pathlib import Path

root = Path(__file__).resolve().parent.parent
out, unit = Path(sys.argv[1]).resolve(), sys.argv[2]
reports = out / "reports/asap7" / unit / "base"
logs = out / "logs/asap7" / unit / "base"

results = out / "results/asap7" / unit / "base"
for name in ("6_final.odb", "6_final.spef"):
    if not (results / name).is_file():
        sys.exit(f"no {name}, so the layout of {unit} did not finish")
run = subprocess.run(
    ["make", "--no-print-directory", "-C", os.environ["FLOW_HOME"],
     f"DESIGN_CONFIG={root}/pnr/{unit}/config.mk", f"WORK_HOME={out}",
     f"RUN_SCRIPT={root}/pnr/report.tcl", "RUN_LOG_NAME_STEM=jfh_report", "run"],
    stdout=subprocess.DEVNULL)
if run.returncode:
    sys.exit("pnr/report.tcl failed")


def read(path):
    if not path.is_file():
        sys.exit(f"no report {path.name}")
    return path.read_text()


# A slack printed as -0.0 is still negative, so the sign is taken from the text.
def timing_sections(text):
    sections = {}
    for part in re.split(r"^section ", text, flags=re.M)[1:]:
        title, _, body = part.partition("\n")
        if f"end {title}" not in body:
            sys.exit(f"section {title} of jfh_timing.rpt is cut short")
        slacks = []
        for line in body.splitlines():
            if "slack" not in line:
                continue
            found = re.fullmatch(r"\s*(-?[0-9]+\.[0-9]+)\s+slack \((MET|VIOLATED)\)\s*", line)
            if not found:
                sys.exit(f"unparsed slack line in section {title}: {line.strip()}")
            negative = found.group(1).startswith("-") or found.group(2) == "VIOLATED"
            slacks.append((float(found.group(1)), negative))
        if not slacks:
            sys.exit(f"no slack in section {title}")
        if len(slacks) != body.count("Startpoint:"):
            sys.exit(f"a path without its slack in section {title}")
        sections[title] = (min(value for value, _ in slacks), any(negative for _, negative in slacks))
    return sections


def metric(metrics, key):
    if key not in metrics:
        sys.exit(f"no {key} in the flow metrics")
    if not isinstance(metrics[key], (int, float)):
        sys.exit(f"{key} in the flow metrics is not a number: {metrics[key]}")
    return metrics[key]


def run_time_and_memory():
    seconds, peak = 0.0, 0
    for log in sorted(logs.glob("[1-6]_*.log")):
        for clock, memory in re.findall(r"Elapsed time: ([0-9:.]+)\S*.*?Peak memory: (\d+)KB", read(log)):
            seconds += sum(float(part) * 60 ** i for i, part in enumerate(reversed(clock.split(":"))))
            peak = max(peak, int(memory))
    if not seconds:
        sys.exit("no run time in the flow logs")
    return round(seconds / 60, 1), round(peak / 2 ** 20, 2)


checks = [("setup", "WC"), ("setup", "BC"), ("hold", "WC"), ("hold", "BC")]
timing = timing_sections(read(reports / "jfh_timing.rpt"))
for check, corner in checks:
    if f"{check} {corner}" not in timing:
        sys.exit(f"no {check} section at {corner} in jfh_timing.rpt")

finish = json.loads(read(logs / "6_report.json"))
route = json.loads(read(logs / "5_2_route.json"))
unrouted = re.search(r"unrouted nets (\d+)", read(reports / "jfh_nets.rpt"))
if not unrouted:
    sys.exit("no unrouted net count")

figures = {
    "cells": metric(finish, "finish__design__instance__count__stdcell"),
    "macros": metric(finish, "finish__design__instance__count__macros"),
    "area (um2)": round(metric(finish, "finish__design__instance__area"), 1),
    "utilisation (%)": round(100 * metric(finish, "finish__design__instance__utilization"), 1),
    # the count after the last routing pass, including the reroute after antenna repair
    "router DRC violations": metric(route, "detailedroute__route__drc_errors"),
    "unrouted nets": int(unrouted.group(1)),
}
minutes, memory = run_time_and_memory()
figures["flow run time (min)"] = minutes
figures["peak memory (GB)"] = memory
print(f"layout of {unit}")
for name, value in figures.items():
    print(f"  {name:<28} {value}")
passed = figures["router DRC violations"] == 0 and figures["unrouted nets"] == 0

for check, corner in checks:
    slack, negative = timing[f"{check} {corner}"]
    print(f"{check} at {corner}")
    print(f"  {'worst slack (ps)':<28} {slack}{' (negative)' if negative else ''}")
    passed = passed and not negative

print(f"sign-off of {unit} {'passed' if passed else 'failed'}")
sys.exit(0 if passed else 1)
