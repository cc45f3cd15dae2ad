#!/usr/bin/env python3

import argparse
import json
import math
import re
import sys
from pathlib import Path

from flow_reports import NUMBER, PLATFORM, ReportError, read_report, require

VARIANT = "reduced"
STA_FILE = "6_tt_sta.txt"
STAGE_LOGS = ["1_2_yosys", "1_synth", "2_1_floorplan", "3_3_place_gp", "3_5_place_dp", "4_1_cts",
              "5_1_grt", "5_2_route", "6_report"]
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.", re.M)
# The flow's final report and syn/pnr_sta.tcl time the same layout with the same parasitics,
# so the flow's worst slack over both corners must match the per-corner figures to within the
# rounding of the two reports.
TOLERANCE = 0.5
CELL_LIMIT = 40000  # standard cells of one layout run
# STA reports a slack of 1e30 where no path is timed.
NO_PATH = 1e6


def read_metric(path, key):
    try:
        metrics = json.loads(read_report(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}")
    if not isinstance(metrics.get(key), (int, float)) or not math.isfinite(metrics[key]):
        raise ReportError(f"{path}: no figure {key}")
    return metrics[key]


def read_sta(path, layout):
    text = read_report(path, layout, "syn/pnr_sta.tcl")
    figures = {}
    for line in text.splitlines():
        match = re.fullmatch(rf"(.+) ({NUMBER})", line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line '{line}'")
        figures[match.group(1)] = float(match.group(2))
    labels = [f"{check} {corner} {kind}" for check in ("setup", "hold") for corner in ("WC", "BC")
              for kind in ("worst slack", "tns")]
    for label in labels + ["standard cells", "macros", "unrouted nets"]:
        if label not in figures:
            raise ReportError(f"{path}: no figure '{label}'")
    return figures


def run_time(logs):
    total = 0.0
    for stage in STAGE_LOGS:
        if not (logs / f"{stage}.log").is_file():
            raise ReportError(f"missing log {logs / stage}.log")
    for log in sorted(logs.glob("*.log")):
        times = ELAPSED.findall(log.read_text(errors="replace"))
        if log.stem in STAGE_LOGS and not times:
            raise ReportError(f"{log}: no elapsed time")
        for hours, minutes, seconds in times:
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def main():
    parser = argparse.ArgumentParser(description="Summarize a finished layout run of one unit.")
    parser.add_argument("work_home", type=Path, help="WORK_HOME of the flow run")
    parser.add_argument("--design", required=True, help="DESIGN_NAME of the run")
    args = parser.parse_args()

    run = Path(PLATFORM) / args.design / VARIANT
    logs = args.work_home / "logs" / run
    results = args.work_home / "results" / run
    failures = []
    try:
        layout = results / "6_final.odb"
        require(layout, "layout")
        sta = read_sta(args.work_home / "reports" / run / STA_FILE, layout)
        final = logs / "6_report.json"
        core = read_metric(final, "finish__design__core__area")
        die = read_metric(final, "finish__design__die__area")
        flow_setup = read_metric(final, "finish__timing__setup__ws")
        flow_hold = read_metric(final, "finish__timing__hold__ws")
        drc = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
        route_hold = read_metric(logs / "5_1_grt.json", "globalroute__timing__hold__ws")
        seconds = run_time(logs)
    except ReportError as error:
        print(f"report_pnr: {error}", file=sys.stderr)
        return 1

    rows = [
        ("standard cells", f"{sta['standard cells']:.0f}"),
        ("macros", f"{sta['macros']:.0f}"),
        ("core area (um2)", f"{core:.1f}"),
        ("die area (um2)", f"{die:.1f}"),
        *[(f"{check} {corner} worst slack, TNS (ps)",
           f"{sta[f'{check} {corner} worst slack']:.1f}, {sta[f'{check} {corner} tns']:.1f}")
          for check in ("setup", "hold") for corner in ("WC", "BC")],
        ("hold worst slack after global route, drop to BC (ps)",
         f"{route_hold:.1f}, {route_hold - sta['hold BC worst slack']:.1f}"),
        ("router DRC violations", f"{drc:.0f}"),
        ("unrouted nets", f"{sta['unrouted nets']:.0f}"),
        ("run time (min)", f"{seconds / 60:.1f}"),
    ]
    print(f"Layout of {args.design} after finish ({args.work_home})")
    width = max(len(label) for label, _ in rows)
    for label, value in rows:
        print(f"  {label.ljust(width)}  {value}")

    # The per-corner figures are rounded to 0.1 ps, so a violation below 0.05 ps shows only in
    # the flow's unrounded worst slack.
    for check, flow in (("setup", flow_setup), ("hold", flow_hold)):
        ours = min(sta[f"{check} WC worst slack"], sta[f"{check} BC worst slack"])
        if abs(ours - flow) > TOLERANCE:
            failures.append(f"{check} worst slack over both corners is {ours:.1f} ps, "
                            f"the flow's final report has {flow:.1f} ps")
        if flow < 0:
            failures.append(f"negative {check} slack in the flow's final report ({flow} ps)")
    if sta["standard cells"] > CELL_LIMIT:
        failures.append(f"{sta['standard cells']:.0f} standard cells, above {CELL_LIMIT}")
    if sta["unrouted nets"]:
        failures.append(f"{sta['unrouted nets']:.0f} unrouted nets")
    if drc:
        failures.append(f"{drc:.0f} router DRC violations")
    for check in ("setup", "hold"):
        for corner in ("WC", "BC"):
            if sta[f"{check} {corner} worst slack"] < 0:
                failures.append(f"negative {check} slack at {corner}")
            if abs(sta[f"{check} {corner} worst slack"]) >= NO_PATH:
                failures.append(f"no {check} path timed at {corner}")
    for failure in failures:
        print(f"report_pnr: {args.design}: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
