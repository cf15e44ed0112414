#!/usr/bin/env python3
"""Check the layout of one unit from the flow's reports and print its table row.

Usage: btm_flow_report.py FLOW_DIR UNIT

Exits with 1 when a report or one of its sections is missing or unreadable, and when the layout
misses a goal: an unrouted net, a router DRC violation, or negative setup or hold slack at WC or BC
(the unrounded worst slack below zero, or any failing endpoint).
"""
import re
import sys
from pathlib import Path

CORNER_KEYS = [f"{check}_slack_{corner}" for corner in ("WC", "BC") for check in ("setup", "hold")]
FAILING_KEYS = [f"{check}_failing_endpoints_{corner}" for corner in ("WC", "BC") for check in ("setup", "hold")]
FINISH_SECTIONS = ["finish report_tns", "finish report_worst_slack", "finish report_checks -path_delay max",
                   "finish report_checks -path_delay min", "finish hold_violation_count",
                   "finish setup_violation_count"]
ELAPSED = re.compile(r"Elapsed time: ([\d:.]+)\[h:\]min:sec.*Peak memory: (\d+)KB")
STAGE_LOGS = ["1_2_yosys", "2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report"]


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def parse_time(text):
    parts = [float(p) for p in text.split(":")]
    seconds = 0.0
    for part in parts:
        seconds = seconds * 60 + part
    return seconds


def main(flow_dir, unit):
    reports = flow_dir / "reports/asap7" / unit / "base"
    logs = flow_dir / "logs/asap7" / unit / "base"

    # corner figures
    corners = {}
    for line in read(reports / "btm_corners.rpt").splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise ReportError(f"unparsed line in btm_corners.rpt: {line!r}")
        corners[fields[0]] = fields[1]
    required = CORNER_KEYS + FAILING_KEYS + ["standard_cells", "macros", "unrouted_nets", "signal_nets", "hold_buffers",
                              "hold_buffers_input_fanout", "hold_buffers_input_path_max"]
    for key in required:
        if key not in corners:
            raise ReportError(f"btm_corners.rpt has no {key}")
    slacks = {}
    for key in CORNER_KEYS:
        if corners[key] == "none":
            raise ReportError(f"{key}: no constrained path")
        slacks[key] = float(corners[key])
    failing = {key: int(corners[key]) for key in FAILING_KEYS}

    # the flow's final report must hold its sections
    finish = read(reports / "6_finish.rpt")
    for section in FINISH_SECTIONS:
        if section not in finish:
            raise ReportError(f"6_finish.rpt has no section '{section}'")

    # router violations, from the router's last count and its report of one entry each
    counts = re.findall(r"Number of violations = (\d+)", read(logs / "5_2_route.log"))
    if not counts:
        raise ReportError("5_2_route.log has no violation count")
    drc = max(int(counts[-1]), read(reports / "5_route_drc.rpt").count("violation type"))

    # wall time and peak memory of every stage
    wall = 0.0
    peak_kb = 0
    for stage in STAGE_LOGS:
        if not ELAPSED.search(read(logs / f"{stage}.log")):
            raise ReportError(f"{stage}.log has no elapsed time")
    for log in sorted(logs.glob("[1-6]_*.log")):
        for match in ELAPSED.finditer(log.read_text(errors="replace")):
            wall += parse_time(match.group(1))
            peak_kb = max(peak_kb, int(match.group(2)))

    config = read(Path(__file__).resolve().parent.parent / "syn/config.mk")
    match = re.search(rf"^BTM_SIZE_{unit} = (.*)$", config, re.M)
    size = match.group(1) if match else "full"

    unrouted = int(corners["unrouted_nets"])
    print(f"{unit} | {size} | {corners['standard_cells']} cells | {corners['macros']} macros | "
          f"setup WC {slacks['setup_slack_WC']:.1f} BC {slacks['setup_slack_BC']:.1f} ps | "
          f"hold WC {slacks['hold_slack_WC']:.1f} BC {slacks['hold_slack_BC']:.1f} ps | "
          f"failing endpoints {sum(failing.values())} | "
          f"hold buffers {corners['hold_buffers']} (inputs {corners['hold_buffers_input_fanout']}, "
          f"one input path at most {corners['hold_buffers_input_path_max']}) | "
          f"DRC {drc} | unrouted {unrouted} of {corners['signal_nets']} | "
          f"{wall / 60:.1f} min | {peak_kb / 1e6:.1f} GB")

    misses = [f"{key} {value:.3f} ps" for key, value in slacks.items() if value < 0]
    misses += [f"{key} {value}" for key, value in failing.items() if value]
    if drc:
        misses.append(f"{drc} DRC violations")
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    if misses:
        print(f"{unit}: missed: {', '.join(misses)}")
        return 1
    print(f"{unit}: met")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    try:
        sys.exit(main(Path(sys.argv[1]), sys.argv[2]))
    except (ReportError, ValueError) as error:
        print(f"{sys.argv[2]}: report check failed: {error}")
        sys.exit(1)
