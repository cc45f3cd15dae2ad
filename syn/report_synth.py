#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

from flow_reports import NUMBER, PLATFORM, ReportError, read_report, require

TOPS = ("tattler_tcu", "tattler_calo")  # blocks, split into their units
MACRO_PREFIX = "fakeram"
VARIANTS = {"default": "base", "reduced": "reduced"}  # TT_SIZE to FLOW_VARIANT
STAT_FILE = "synth_stat.txt"
TIMING_FILES = {"setup": "synth_sta_setup.txt", "hold": "synth_sta_hold.txt",
                "units": "synth_sta_units.txt"}
STAT_ROW = re.compile(r"^\s*(\d+|-)\s+(?:-|[-+.\dEe]+)\s+(\S.*?)\s*$")
STAT_TEXT = re.compile(r"^\s*([+|]|Chip area for|of which used for)")
SLACK = re.compile(rf"^\s*({NUMBER})\s+slack \((?:MET|VIOLATED)\)\s*$", re.M)


# CELL STATISTICS
def parse_stat(text):
    modules, totals = {}, {}
    module = section = None
    for line in text.splitlines():
        header = re.fullmatch(r"=== (.+) ===", line.strip())
        if header:
            module = header.group(1).lstrip("\\")
            if module != "design hierarchy":
                modules[module] = {"cells": {}, "submodules": {}}
            continue
        if module is None or not line.strip() or STAT_TEXT.match(line):
            continue
        row = STAT_ROW.match(line)
        if not row:
            raise ReportError(f"{STAT_FILE}: unparsed line '{line.strip()}'")
        count = 0 if row.group(1) == "-" else int(row.group(1))
        label = row.group(2).lstrip("\\")
        if module == "design hierarchy":
            totals.setdefault(label, count)
        elif label in ("cells", "submodules"):
            section = label
        elif label.split()[-1] in ("wires", "bits", "ports", "memories", "processes"):
            section = None
        elif section is None:
            raise ReportError(f"{STAT_FILE}: row outside the cell list '{line.strip()}'")
        else:
            modules[module][section][label] = count
    if not modules or not totals:
        raise ReportError(f"{STAT_FILE}: no module statistics or no design hierarchy")
    return modules, totals


def flatten(modules, name):
    if name not in modules:
        raise ReportError(f"{STAT_FILE}: no statistics for {name}")
    cells = dict(modules[name]["cells"])
    for sub, instances in modules[name]["submodules"].items():
        for cell, count in flatten(modules, sub).items():
            cells[cell] = cells.get(cell, 0) + count * instances
    return cells


def unit_cells(modules, totals, design):
    """Standard cells and macros of each unit, with the top level's own cells apart."""
    parts = {design: flatten(modules, design)}
    if design in TOPS:
        parts = {sub: flatten(modules, sub) for sub in modules[design]["submodules"]}
        parts["top level"] = modules[design]["cells"]
    units = {}
    for module, cells in parts.items():
        if module != "top level" and sum(cells.values()) != totals.get(module):
            raise ReportError(f"{STAT_FILE}: {module} adds up to {sum(cells.values())} cells, "
                              f"the design hierarchy gives {totals.get(module)}")
        macros = {cell: count for cell, count in cells.items() if cell.startswith(MACRO_PREFIX)}
        units[module.split("$")[0]] = (sum(cells.values()) - sum(macros.values()), macros)
    total = sum(standard + sum(macros.values()) for standard, macros in units.values())
    if total != totals.get("cells"):
        raise ReportError(f"{STAT_FILE}: the units add up to {total} cells, the design total "
                          f"is {totals.get('cells')}")
    return units


# TIMING
def section(text, title, where):
    parts = re.split(r"(?m)^=== (.+)$", text)
    found = dict(zip(parts[1::2], parts[2::2]))
    if title not in found:
        raise ReportError(f"{where}: no section '{title}'")
    return found[title]


def figure(text, label, where):
    match = re.search(rf"^{label} ({NUMBER})\s*$", text, re.M)
    if not match:
        raise ReportError(f"{where}: no figure '{label}'")
    return float(match.group(1))


def worst_path(text, where):
    slacks = [float(value) for value in SLACK.findall(text)]
    if not slacks or len(slacks) != text.count("Startpoint: "):
        raise ReportError(f"{where}: no path or a path without slack")
    return min(slacks)


def main():
    parser = argparse.ArgumentParser(description="Summarize the synthesis reports of the flow.")
    parser.add_argument("work_home", type=Path, help="WORK_HOME of the flow run")
    parser.add_argument("--design", default=TOPS[0], help="DESIGN_NAME of the run")
    parser.add_argument("--size", choices=VARIANTS, default="default", help="TT_SIZE of the run")
    args = parser.parse_args()

    run = Path(PLATFORM) / args.design / VARIANTS[args.size]
    folder = args.work_home / "reports" / run
    netlist = args.work_home / "results" / run / "1_synth.odb"
    rows, summary, macro_total = [], [], {}
    try:
        require(netlist, "netlist")
        reports = {check: read_report(folder / name, netlist, "syn/sta.tcl")
                   for check, name in TIMING_FILES.items()}
        units = unit_cells(*parse_stat(read_report(folder / STAT_FILE)), args.design)

        for check, corner, min_max in (("setup", "WC", "max"), ("hold", "BC", "min")):
            text = section(reports[check], f"summary {check} {corner}", TIMING_FILES[check])
            summary.append([f"{check} {corner}"] + [
                figure(text, f"{label} {min_max}", TIMING_FILES[check])
                for label in ("worst slack", "tns", "violating endpoints")])

        for name, (standard, macros) in units.items():
            slacks = []
            for check in ([] if name == "top level" else ["setup WC", "internal WC", "hold BC"]):
                where = f"{TIMING_FILES['units']}, {name} {check}"
                slacks.append(worst_path(section(reports["units"], f"unit {name} {check}", where),
                                         where))
            for macro, count in macros.items():
                macro_total[macro] = macro_total.get(macro, 0) + count
            rows.append((name, standard, slacks, sum(macros.values())))
    except ReportError as error:
        print(f"report_synth: {error}", file=sys.stderr)
        return 1

    print(f"Synthesis of {args.design}, TT_SIZE={args.size} ({folder})\n")
    name_width = max([14] + [len(row[0]) + 2 for row in rows])
    print(f"{'unit':<{name_width}}{'std cells':>10}{'macros':>8}{'setup WC':>10}{'reg-reg WC':>12}"
          f"{'hold BC':>9}")
    for name, standard, slacks, macros in rows + [("total", sum(row[1] for row in rows), [],
                                                    sum(macro_total.values()))]:
        timing = "".join(f"{value:>{width}.1f}" for value, width in zip(slacks, (10, 12, 9)))
        print(f"{name:<{name_width}}{standard:>10}{macros:>8}{timing}")
    print("\nRAM macros: " + (", ".join(f"{count} {macro}" for macro, count in
                                        sorted(macro_total.items())) or "none"))
    print(f"\n{'check':<10}{'worst slack':>12}{'TNS':>14}{'violating endpoints':>21}")
    for check, worst, tns, violations in summary:
        print(f"{check:<10}{worst:>12.1f}{tns:>14.1f}{violations:>21.0f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
