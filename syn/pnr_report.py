#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def missing(message):
    print(f"FAIL layout report: {message}")
    sys.exit(2)


def read(path):
    if not path.is_file():
        missing(f"no {path}")
    return path.read_text()


def figure(text, pattern, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        missing(f"no {name} in the figures of the final layout")
    return match.groups()


reports, logs = Path(sys.argv[1]), Path(sys.argv[2])
figures = read(reports / "6_figures.rpt")

# TIMING
print(f"{'corner':8}{'check':8}{'worst slack (ps)':>18}{'total negative (ps)':>22}")
slacks = {}
for corner in CORNERS:
    for check in CHECKS:
        worst, total = figure(figures, rf"^timing {corner} {check} worst (\S+) total (\S+)$",
                              f"{check} slack at {corner}")
        slacks[corner, check] = float(worst), float(total)
        print(f"{corner:8}{check:8}{float(worst):18.2f}{float(total):22.2f}")

# AREA AND ROUTING
core_area, = figure(figures, r"^core_area (\S+)$", "core area")
cell_area, = figure(figures, r"^cell_area (\S+)$", "cell area")
macro_area, = figure(figures, r"^macro_area (\S+)$", "macro area")
utilization, = figure(figures, r"^utilization (\S+)$", "utilization")
macros, = figure(figures, r"^macros (\d+)$", "macro count")
nets, unrouted = map(int, figure(figures, r"^nets (\d+) unrouted (\d+)$", "routed nets"))
violations = len(re.findall(r"^\s*violation type:", read(reports / "5_route_drc.rpt"), re.MULTILINE))
print(f"core area {float(core_area):,.1f} um2, standard cells {float(cell_area):,.1f} um2, "
      f"macros {float(macro_area):,.1f} um2, utilization {utilization} %")
print(f"macros {macros}, nets {nets:,} of which {unrouted} unrouted, router DRC violations {violations}")

# STAGES
print(f"{'stage':28}{'wall':>12}{'peak memory (MB)':>18}")
stage_logs = sorted(logs.glob("[0-9]_*.log"))
names = [log.stem for log in stage_logs]
for needed in ("2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report"):
    if needed not in names:
        missing(f"no log of stage {needed} in {logs}")
for log in stage_logs:
    match = re.search(r"Elapsed time: (\S+)\[h:\]min:sec\..*Peak memory: (\d+)KB", log.read_text())
    if not match:
        missing(f"{log} has no line of time and memory")
    print(f"{log.stem:28}{match.group(1):>12}{int(match.group(2)) / 1024:18,.0f}")

# VERDICT
faults = [f"{check} at {corner} ({worst:.2f} ps, total {total:.2f} ps)"
          for (corner, check), (worst, total) in slacks.items() if worst < 0]
if unrouted:
    faults.append(f"{unrouted} unrouted nets")
if violations:
    faults.append(f"{violations} DRC violations")
if faults:
    print("FAIL layout: " + ", ".join(faults))
    sys.exit(1)
print("PASS layout: every net routed, no DRC violation, setup and hold met at " + " and ".join(CORNERS))
