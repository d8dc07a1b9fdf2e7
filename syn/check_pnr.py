#!/usr/bin/env python3
"""Read the reports of one layout and fail unless it is routed, clean and meets timing."""

import json
import math
import re
import sys
from pathlib import Path

STAGES = ["1_synth", "2_1_floorplan", "3_3_place_gp", "3_5_place_dp", "4_1_cts", "5_1_grt",
          "5_2_route", "6_report"]
CORNERS = ["WC", "BC"]
CORNER_LINE = re.compile(r"corner (\w+) (setup|hold)_slack_ps (-?[0-9.]+) from (\S+) to (\S+)$")
CLOCK_LINE = re.compile(r"clock (\S+) period_ps ([0-9.]+)$")
CHECK_LINE = re.compile(r"constraint_check (clean|faulty)$")
CLOCK_PERIOD_PS = 2222.0  # 450 MHz


def metrics(logs, stage):
    path = logs / f"{stage}.json"
    return json.loads(path.read_text()) if path.exists() else None


def best_figures(logs):
    """Slack of the last stage that timed the design, for a layout that stopped early."""
    for stage in reversed(STAGES):
        found = metrics(logs, stage) or {}
        setup = [value for key, value in found.items() if key.endswith("__timing__setup__ws")]
        hold = [value for key, value in found.items() if key.endswith("__timing__hold__ws")]
        if setup:
            hold_text = f"{hold[0]} ps" if hold else "not reported"
            return f"last timed stage {stage}, setup {setup[0]} ps, hold {hold_text}, both corners"
    return "no stage timed the design"


def main():
    work = Path(sys.argv[1])
    run = sys.argv[2]
    logs = work / "logs/asap7" / run / "base"
    reports = work / "reports/asap7" / run / "base"
    problems = []

    # Reached the end
    if not (logs / "6_report.log").exists() or not metrics(logs, "6_report"):
        print(f"FAIL {run}: no final report, {best_figures(logs)}")
        return 1
    final = metrics(logs, "6_report")

    # Every net routed and no router DRC
    route_log = logs / "5_2_route.log"
    route = metrics(logs, "5_2_route")
    drc = reports / "5_route_drc.rpt"
    if not route_log.exists() or not route:
        problems.append("no detailed route log or metrics")
    elif "unrouted nets" in route_log.read_text(errors="replace"):
        problems.append("unrouted nets")
    drc_errors = route.get("detailedroute__route__drc_errors") if route else None
    if drc_errors is None:
        problems.append("no DRC count in the route metrics")
    elif drc_errors != 0:
        problems.append(f"{drc_errors} router DRC violations")
    if not drc.exists():
        problems.append("no 5_route_drc.rpt")
    elif "violation type" in drc.read_text(errors="replace"):
        problems.append("5_route_drc.rpt lists violations")

    # Setup and hold slack at each corner
    corner_report = reports / "6_corners.rpt"
    slack = {}
    if not corner_report.exists():
        problems.append("no 6_corners.rpt")
    else:
        periods = {}
        constraint_check = None
        for line in corner_report.read_text().splitlines():
            line = line.strip()
            if found := CORNER_LINE.match(line):
                slack[(found.group(1), found.group(2))] = float(found.group(3))
            elif found := CLOCK_LINE.match(line):
                periods[found.group(1)] = float(found.group(2))
            elif found := CHECK_LINE.match(line):
                constraint_check = found.group(1)
            else:
                problems.append(f"unparsed line in 6_corners.rpt: {line}")
        # The layout must have been timed at the specified clock, with every path constrained
        if "core_clock" not in periods:
            problems.append("no core_clock period in 6_corners.rpt")
        for clock, period in periods.items():
            if period > CLOCK_PERIOD_PS:
                problems.append(f"clock {clock} period {period} ps is longer than {CLOCK_PERIOD_PS}")
        if constraint_check is None:
            problems.append("no constraint check in 6_corners.rpt")
        elif constraint_check != "clean":
            problems.append("the constraint check found unconstrained or unclocked points, "
                            "see 6_check_setup.rpt")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            value = slack.get((corner, check))
            if value is None:
                problems.append(f"no {check} slack at {corner}")
            # A printed -0.000 is a negative slack, so the sign decides, not the rounded value
            elif math.copysign(1.0, value) < 0:
                problems.append(f"{check} slack {value:.3f} ps at {corner}")

    cells = final.get("finish__design__instance__count__stdcell")
    macros = final.get("finish__design__instance__count__macros")
    area = final.get("finish__design__instance__area")
    util = final.get("finish__design__instance__utilization")
    if None in (cells, macros, area, util):
        problems.append("no cell count, area or utilization in the final metrics")
    def shown(value):
        return "none" if value is None else f"{value:.3f}"

    figures = ", ".join(f"{corner} setup {shown(slack.get((corner, 'setup')))} hold "
                        f"{shown(slack.get((corner, 'hold')))}" for corner in CORNERS)
    summary = (f"{run} cells {cells} macros {macros} area_um2 {area} utilization {util} "
               f"drc {drc_errors} slack_ps {figures}")
    (work / "pnr_summary.txt").write_text(summary + "\n")
    if problems:
        print(f"FAIL {summary}: " + "; ".join(problems))
        return 1
    print(f"PASS {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
