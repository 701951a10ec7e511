import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

work = Path(sys.argv[1])
unit = sys.argv[2]
logs = work / "logs" / "asap7" / unit / "base"
reports = work / "reports" / "asap7" / unit / "base"
problems = []


def read(path):
    if not path.is_file():
        problems.append(f"no report {path}")
        return None
    return path.read_text(errors="replace")


# CORNER REPORT
patterns = {
    "cells": r"cells (\d+)",
    "macros": r"macros (\d+)",
    "area": r"area (\d+\.\d) (\d+\.\d) (\d+\.\d)",
    "utilization": r"utilization (\d+\.\d)",
    "nets": r"nets (\d+)",
    "unrouted": r"unrouted (\d+)",
    "slack": r"(setup|hold) (WC|BC) (-?\d+\.\d{3}) (\S+) (\S+)",
}
field = {}
slack = {}
text = read(logs / "layout_report.log")
for line in (text or "").splitlines():
    if not line.startswith("LAYOUT "):
        continue
    body = line[len("LAYOUT "):]
    for key, pattern in patterns.items():
        match = re.fullmatch(pattern, body)
        if match:
            if key == "slack":
                slack[match[1], match[2]] = (float(match[3]), match[4], match[5])
            else:
                field[key] = match.groups()
            break
    else:
        problems.append(f"unparsed report line: {line}")
if text is not None:
    for key in patterns:
        if key != "slack" and key not in field:
            problems.append(f"corner report has no {key}")
    for corner in CORNERS:
        for check in CHECKS:
            if (check, corner) not in slack:
                problems.append(f"corner report has no {check} slack at {corner}")

# ROUTER
drc = None
text = read(logs / "5_2_route.json")
if text is not None:
    try:
        drc = json.loads(text)["detailedroute__route__drc_errors"]
    except (ValueError, KeyError):
        problems.append("route metrics have no DRC count")
# The router leaves its violation file empty when none are left.
drc_file = reports / "5_route_drc.rpt"
if drc_file.is_file() and "violation type" in drc_file.read_text(errors="replace"):
    problems.append(f"router violations listed in {drc_file}")

# RUN TIME
seconds = 0
peak = 0
step_logs = sorted(logs.glob("[1-6]_*.log"))
if not any(log.name == "6_report.log" for log in step_logs):
    problems.append("no final report log")
for log in step_logs:
    if log.name.endswith(".tmp.log"):
        continue
    match = re.search(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+)(?:\.\d+)?\[h:\]min:sec\..*"
                      r"Peak memory: (\d+)KB", log.read_text(errors="replace"), re.M)
    if not match:
        problems.append(f"no elapsed time in {log}")
        continue
    hours, minutes, secs, memory = match.groups()
    seconds += int(hours or 0) * 3600 + int(minutes) * 60 + int(secs)
    peak = max(peak, int(memory))

# FIGURES
name = f"check_layout: {unit}:"
if len(field) == len(patterns) - 1:
    total, cells_area, core = field["area"]
    print(f"{name} {int(field['cells'][0]):,} cells, {field['macros'][0]} macros, "
          f"area {total} um2 ({cells_area} in cells) on a core of {core} um2, "
          f"utilization {field['utilization'][0]} %")
    print(f"{name} {int(field['nets'][0]):,} nets, {field['unrouted'][0]} unrouted, "
          f"{drc} router DRC violations")
    if field["unrouted"][0] != "0":
        problems.append(f"{field['unrouted'][0]} unrouted nets")
if drc is not None and drc != 0:
    problems.append(f"{drc} router DRC violations")
for corner in CORNERS:
    for check in CHECKS:
        if (check, corner) in slack:
            value, start, end = slack[check, corner]
            print(f"{name} worst {check} slack at {corner} {value:+.3f} ns, {start} -> {end}")
            if value < 0:
                problems.append(f"negative {check} slack at {corner}")
print(f"{name} flow run time {seconds // 3600} h {seconds // 60 % 60} min {seconds % 60} s, "
      f"peak memory {peak / 1048576:.1f} GB")

for problem in problems:
    print(f"{name} {problem}")
print(f"{name} {'FAIL' if problems else 'PASS'}")
sys.exit(1 if problems else 0)
