#!/usr/bin/env python3
"""Sum up a layout run and fail on any missing or failed figure."""
import argparse
import re
import sys
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("--work", required=True, help="the flow's WORK_HOME")
parser.add_argument("--design", required=True, help="the flow's DESIGN_NICKNAME")
parser.add_argument("--check", required=True, help="output of check.tcl")
parser.add_argument("--out", required=True)
args = parser.parse_args()

work = Path(args.work)
logs = work / "logs" / "asap7" / args.design / "base"
reports = work / "reports" / "asap7" / args.design / "base"
lines = []
failures = []


def fail(text):
    failures.append(text)
    lines.append("FAIL " + text)


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


# run time and peak memory of each step
elapsed = 0.0
peak = 0
steps = 0
for log in sorted(logs.glob("[1-6]_*.log")):
    for match in re.finditer(r"Elapsed time: ([\d:.]+)\[h:\]min:sec.*?Peak memory: (\d+)KB", log.read_text()):
        elapsed += seconds(match.group(1))
        peak = max(peak, int(match.group(2)))
        steps += 1
if steps == 0:
    fail(f"no step times in {logs}")
else:
    lines.append(f"flow steps: {steps}, run time {elapsed / 60:.1f} min, peak memory {peak / 1048576:.2f} GB")

# synthesized cells
stat = reports / "synth_stat.txt"
if stat.exists():
    text = stat.read_text()
    cells = re.findall(r"^\s*(\d+)\s+[\d.]+(?:[eE][+-]?\d+)?\s+cells\s*$", text, re.M) or re.findall(r"Number of cells:\s+(\d+)", text)
    area = re.findall(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", text)
    if cells:
        lines.append(f"synthesized cells: {cells[-1]}" + (f", area {float(area[-1]):.1f} um2" if area else ""))
    else:
        fail(f"no cell count in {stat}")
else:
    fail(f"no synthesis report {stat}")

# router drc violations, from the last count of the detailed router
route_log = logs / "5_2_route.log"
if route_log.exists():
    counts = re.findall(r"Number of violations = (\d+)", route_log.read_text())
    if not counts:
        fail(f"no violation count in {route_log}")
    else:
        lines.append(f"router drc violations: {counts[-1]}")
        if int(counts[-1]) != 0:
            fail("router drc violations")
else:
    fail(f"no detailed route log {route_log}")

# figures of the routed design
check = Path(args.check)
figures = {}
if check.exists():
    for line in check.read_text().splitlines():
        if ": " in line:
            key, value = line.split(": ", 1)
            figures.setdefault(key, value)
            if key in ("unrouted net", "check_setup"):
                lines.append(line)
else:
    fail(f"no check output {check}")

if figures.get("parasitics") != "extracted":
    fail("timing not on extracted parasitics")

for key in ("parasitics", "signal nets", "core cells"):
    if key in figures:
        lines.append(f"{key}: {figures[key]}")
    else:
        fail(f"no '{key}' in {check}")

if "unrouted nets" not in figures:
    fail(f"no unrouted net count in {check}")
else:
    lines.append(f"unrouted nets: {figures['unrouted nets']}")
    if int(figures["unrouted nets"]) != 0:
        fail("unrouted nets")

for corner in ("WC", "BC"):
    for kind in ("setup", "hold"):
        key = f"{corner} {kind} worst slack"
        if key not in figures:
            fail(f"no {key} in {check}")
            continue
        value = figures[key]
        lines.append(f"{key}: {value}")
        slack = float(value.split()[0])
        if slack != slack or slack < 0:
            fail(f"{corner} {kind} slack negative or not a number")

if figures.get("check_setup lines") != "0":
    fail("check_setup reports unconstrained or unclocked paths")

lines.append("pnr: " + ("passed" if not failures else f"failed, {len(failures)} checks"))
Path(args.out).write_text("\n".join(lines) + "\n")
print("\n".join(lines))
sys.exit(1 if failures else 0)
