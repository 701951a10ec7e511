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
    "unannotated": r"unannotated (\d+)",
    "timing_checks_clean": r"timing_checks_clean ([01])",
    "slack": r"(setup|hold) (WC|BC) (-?\d+\.\d{3}) (\S+) (\S+)",
}
field = {}
slack = {}
slack_text = {}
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
                slack_text[match[1], match[2]] = match[3]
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

# PORT CONSTRAINTS
# Every port but the clock has its own minimum and maximum delay in the
# constraints that the flow wrote for the routed design.
PERIOD_PS = 2604.0
BUDGET = {("input", "-min"): 0.05, ("input", "-max"): 0.25,
          ("output", "-min"): -0.05, ("output", "-max"): 0.25}
results = work / "results" / "asap7" / unit / "base"
netlist = read(results / "6_final.v")
sdc = read(results / "6_final.sdc")
ports = {}
if netlist is not None and sdc is not None:
    for kind, msb, lsb, name in re.findall(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\S+);",
                                           netlist, re.M):
        if msb is None or msb == "":
            ports[name] = kind
        else:
            for bit in range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1):
                ports[f"{name}[{bit}]"] = kind
    if not ports:
        problems.append("no ports found in the routed netlist")
    clocks = re.findall(r"^create_clock .*$", sdc, re.M)
    if clocks != [f"create_clock -name i_clk -period {PERIOD_PS:.4f} [get_ports {{i_clk}}]"]:
        problems.append(f"clocks of the routed design are {clocks}, not i_clk at {PERIOD_PS:.0f} ps")
    delays = {}
    for line in re.findall(r"^set_(?:input|output)_delay .*$", sdc, re.M):
        match = re.fullmatch(r"set_(input|output)_delay (-?\d+\.\d+) -clock \[get_clocks \{i_clk\}\] "
                             r"(-min|-max) -add_delay \[get_ports \{(\S+)\}\]", line)
        if not match:
            problems.append(f"unparsed port delay: {line}")
            continue
        kind, value, bound, port = match.groups()
        delays[port, kind, bound] = float(value)
    missing = 0
    for port, kind in sorted(ports.items()):
        if port == "i_clk":
            continue
        for bound in ("-min", "-max"):
            value = delays.get((port, kind, bound))
            expected = BUDGET[kind, bound] * PERIOD_PS
            if value is None or abs(value - expected) > 1e-3:
                missing += 1
                if missing <= 5:
                    problems.append(f"{port}: {kind} {bound} delay {value}, not {expected:.1f} ps")
    if missing > 5:
        problems.append(f"{missing - 5} more port delays missing or wrong")
    if "i_clk" not in ports:
        problems.append("no i_clk port")

# RUN TIME
# GNU time also prints the elapsed time of a step that failed or was
# killed, so those messages fail the run, as does a step log left as .tmp.
seconds = 0
peak = 0
step_logs = sorted(logs.glob("[1-6]_*.log"))
if not any(log.name == "6_report.log" for log in step_logs):
    problems.append("no final report log")
for log in step_logs:
    if log.name.endswith(".tmp.log"):
        problems.append(f"unfinished step log {log}")
        continue
    log_text = log.read_text(errors="replace")
    if re.search(r"^Command (exited with non-zero status|terminated by signal)", log_text, re.M):
        problems.append(f"failed step in {log}")
    match = re.search(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+)(?:\.\d+)?\[h:\]min:sec\..*"
                      r"Peak memory: (\d+)KB", log_text, re.M)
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
    print(f"{name} {field['unannotated'][0]} drivers without parasitics, "
          f"timing checks {'clean' if field['timing_checks_clean'][0] == '1' else 'NOT clean'}, "
          f"{len(ports):,} ports with their delays checked")
    if field["unrouted"][0] != "0":
        problems.append(f"{field['unrouted'][0]} unrouted nets")
    if field["unannotated"][0] != "0":
        problems.append(f"{field['unannotated'][0]} drivers without parasitics")
    if field["timing_checks_clean"][0] != "1":
        problems.append("check_setup found unconstrained or unclocked logic (layout_check_setup.rpt)")
if drc is not None and drc != 0:
    problems.append(f"{drc} router DRC violations")
for corner in CORNERS:
    for check in CHECKS:
        if (check, corner) in slack:
            value, start, end = slack[check, corner]
            print(f"{name} worst {check} slack at {corner} {value:+.3f} ns, {start} -> {end}")
            if slack_text[check, corner].startswith("-"):
                problems.append(f"negative {check} slack at {corner}")
print(f"{name} flow run time {seconds // 3600} h {seconds // 60 % 60} min {seconds % 60} s, "
      f"peak memory {peak / 1048576:.1f} GB")

for problem in problems:
    print(f"{name} {problem}")
print(f"{name} {'FAIL' if problems else 'PASS'}")
sys.exit(1 if problems else 0)
