#!/usr/bin/env python3
"""Prints cell and flop counts, area, worst setup slack per unit and the worst paths from the reports."""
import re
import sys
from pathlib import Path

reports = Path(sys.argv[1])
synth_stat = Path(sys.argv[2])
cells = {}
flops = {}
for line in (reports / "units.txt").read_text().splitlines():
    kind, unit, count = line.split()
    (cells if kind == "cells" else flops)[unit] = int(count)

slack = {}
for path in reports.glob("slack_*.txt"):
    values = re.findall(r"\s(-?[0-9.]+) \((?:MET|VIOLATED)\)", path.read_text())
    slack[path.stem[len("slack_"):]] = min(float(v) for v in values) if values else None

units = sorted(set(cells) | set(slack), key=lambda unit: -cells.get(unit, 0))
print(f"{'unit':<20} {'cells':>9} {'flops':>8} {'worst setup slack (ps)':>24}")
for unit in units:
    value = slack.get(unit)
    text = "unconstrained" if value is None else f"{value:.1f}"
    print(f"{unit:<20} {cells.get(unit, 0):>9} {flops.get(unit, 0):>8} {text:>24}")
print(f"{'total':<20} {sum(cells.values()):>9} {sum(flops.values()):>8}")
area = re.findall(r"Chip area for (?:top )?module '\\\S+': ([0-9.]+)", synth_stat.read_text())
if not area:
    sys.exit(f"no chip area in {synth_stat}")
print(f"area {float(area[-1]):.1f} um2")
print(" ".join((reports / "worst_slack.txt").read_text().split()))
print(" ".join((reports / "tns.txt").read_text().split()))

paths = (reports / "worst_paths.txt").read_text()
for start, end, value in re.findall(
    r"Startpoint: (\S+).*?Endpoint: (\S+).*?(-?[0-9.]+)\s+slack", paths, re.S
)[:5]:
    print(f"path {start} -> {end}: {value} ps")
