#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
TOP = "tattler_tcu"
MACRO_PREFIX = "fakeram"
FLOP_PATTERN = re.compile(r"^(ASYNC_)?DFF|^DHL|^DLL|^SDF")
SIZE_VARIANTS = {"default": "base", "reduced": "reduced"}  # TT_SIZE to FLOW_VARIANT

STAT_FILE = "synth_stat.txt"
SETUP_FILE = "synth_sta_setup.txt"
HOLD_FILE = "synth_sta_hold.txt"
UNIT_FILE = "synth_sta_units.txt"


class ReportError(Exception):
    pass


def read_report(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text


# CELL STATISTICS
STAT_KEYS = {"wires", "wire bits", "public wires", "public wire bits", "ports", "port bits",
             "memories", "memory bits", "processes", "cells", "submodules"}
NUMBER = re.compile(r"^-?\d+(\.\d+)?([eE][-+]?\d+)?$")


def parse_stat(text):
    """Return {module: {"cells": {type: (count, area)}, "submodules": {module: count}}}."""
    modules = {}
    hierarchy_total = None
    current = None
    section = None
    in_hierarchy = False
    for line in text.splitlines():
        header = re.match(r"^=== (.+) ===$", line.strip())
        if header:
            name = header.group(1).lstrip("\\")
            in_hierarchy = name == "design hierarchy"
            current = None
            if not in_hierarchy:
                current = modules.setdefault(name, {"cells": {}, "submodules": {}})
            section = None
            continue
        words = line.split()
        if len(words) < 2 or not words[0].isdigit():
            continue
        count = int(words[0])
        area = 0.0
        rest = words[1:]
        if NUMBER.match(rest[0]):
            area = float(rest[0])
            rest = rest[1:]
        if rest and rest[0] == "-":
            rest = rest[1:]
        label = " ".join(rest)
        if label in STAT_KEYS:
            section = label
            if in_hierarchy and label == "cells":
                hierarchy_total = count
            continue
        if current is None or len(rest) != 1:
            continue
        if section == "cells":
            current["cells"][label] = (count, area)
        elif section == "submodules":
            current["submodules"][label.lstrip("\\")] = count
    if not modules:
        raise ReportError(f"{STAT_FILE}: no module statistics found")
    if hierarchy_total is None:
        raise ReportError(f"{STAT_FILE}: no cell total in the design hierarchy section")
    return modules, hierarchy_total


def flatten(modules, name, trail=()):
    """Cell counts of a module with its submodules, as {type: [count, area]}."""
    if name not in modules:
        raise ReportError(f"{STAT_FILE}: module {name} is instantiated but has no statistics")
    if name in trail:
        raise ReportError(f"{STAT_FILE}: recursive hierarchy at {name}")
    totals = {}
    for cell, (count, area) in modules[name]["cells"].items():
        entry = totals.setdefault(cell, [0, 0.0])
        entry[0] += count
        entry[1] += area
    for sub, instances in modules[name]["submodules"].items():
        for cell, (count, area) in flatten(modules, sub, trail + (name,)).items():
            entry = totals.setdefault(cell, [0, 0.0])
            entry[0] += count * instances
            entry[1] += area * instances
    return totals


def part_name(module, top):
    """Slang names a module after its instance path, as in tt_ram_sp$tt_cmd.u_resp.u_fifo_ram."""
    base, _, path = module.partition("$")
    if top == TOP or "." not in path:
        return base
    return f"{base} ({path.split('.', 1)[1]})"


def natural_key(name):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]


def summarize(cells):
    internal = [cell for cell in cells if cell.startswith("$")]
    if internal:
        raise ReportError(f"{STAT_FILE}: unmapped cells {', '.join(sorted(internal))}")
    standard = {cell: entry for cell, entry in cells.items() if not cell.startswith(MACRO_PREFIX)}
    return {
        "standard": sum(entry[0] for entry in standard.values()),
        "flops": sum(entry[0] for cell, entry in standard.items() if FLOP_PATTERN.search(cell)),
        "area": sum(entry[1] for entry in standard.values()),
        "macros": {cell: entry[0] for cell, entry in cells.items()
                   if cell.startswith(MACRO_PREFIX)},
    }


# TIMING REPORTS
def split_sections(text, where):
    """Split a report at its '=== title' lines into {title: body}."""
    sections = {}
    parts = re.split(r"(?m)^=== (.+)$", text)
    if parts[0].strip():
        raise ReportError(f"{where}: text before the first section")
    for title, body in zip(parts[1::2], parts[2::2]):
        if title in sections:
            raise ReportError(f"{where}: section '{title}' appears twice")
        sections[title] = body
    return sections


def section(sections, title, where):
    if title not in sections:
        raise ReportError(f"{where}: no section '{title}'")
    return sections[title]


def parse_paths(text, where, expected=None):
    """Split an OpenSTA full path report into paths with start, end, slack and logic."""
    paths = []
    for block in re.split(r"(?m)^(?=Startpoint: )", text)[1:]:
        start = re.search(r"^Startpoint: (\S+)", block, re.M)
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)", block, re.M)
        arrival = re.search(r"^\s*(-?\d+(?:\.\d+)?)\s+data arrival time", block, re.M)
        if not (start and end and slack and arrival):
            raise ReportError(f"{where}: path without start, end, arrival or slack")
        ends = {start.group(1), end.group(1), start.group(1).rsplit("/", 1)[0],
                end.group(1).rsplit("/", 1)[0]}
        logic = []
        seen = set()
        for pin, cell in re.findall(r"[\^v] (\S+) \(([A-Za-z0-9_]+)\)\s*$",
                                    block[:arrival.start()], re.M):
            instance = pin.rsplit("/", 1)[0]
            if cell in ("in", "out", "net") or instance in ends or instance in seen:
                continue
            seen.add(instance)
            logic.append(cell)
        paths.append({
            "start": start.group(1),
            "end": end.group(1),
            "slack": float(slack.group(1)),
            "arrival": float(arrival.group(1)),
            "levels": len(logic),
            "logic": logic,
        })
    if not paths:
        raise ReportError(f"{where}: no timing path")
    if expected is not None and len(paths) != expected:
        raise ReportError(f"{where}: expected {expected} path, found {len(paths)}")
    return paths


def worst_first(paths):
    """Sort by slack and drop a path that two path groups both report."""
    unique = {}
    for path in paths:
        unique.setdefault((path["start"], path["end"], path["slack"]), path)
    return sorted(unique.values(), key=lambda path: path["slack"])


def parse_value(text, label, where, kind=float):
    match = re.search(rf"^{label} (-?\d+(?:\.\d+)?)\s*$", text, re.M)
    if not match:
        raise ReportError(f"{where}: no '{label}' line")
    return kind(match.group(1))


def parse_summary(text, where, check):
    return {
        "worst": parse_value(text, f"worst slack {check}", where),
        "tns": parse_value(text, f"tns {check}", where),
        "violations": parse_value(text, f"violating endpoints {check}", where, int),
    }


# OUTPUT
def print_table(title, headers, rows):
    print(title)
    widths = [max(len(str(cell)) for cell in column) for column in zip(headers, *rows)]
    rule = "  ".join("-" * width for width in widths)
    print(rule)
    print("  ".join(str(cell).ljust(width) for cell, width in zip(headers, widths)).rstrip())
    print(rule)
    for row in rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(rule)
    print()


def path_rows(paths, count):
    return [[f"{path['slack']:.1f}", f"{path['arrival']:.1f}", path["levels"], path["start"],
             path["end"]] for path in paths[:count]]


def report_cells(folder, top):
    modules, hierarchy_total = parse_stat(read_report(folder, STAT_FILE))
    if top not in modules:
        raise ReportError(f"{STAT_FILE}: no statistics for the top module {top}")

    parts = [(f"{top} (own cells)", {
        cell: [count, area] for cell, (count, area) in modules[top]["cells"].items()})]
    for sub, instances in sorted(modules[top]["submodules"].items(),
                                 key=lambda item: natural_key(item[0])):
        if instances != 1:
            raise ReportError(f"{STAT_FILE}: {sub} is instantiated {instances} times")
        parts.append((part_name(sub, top), flatten(modules, sub)))

    rows = []
    macro_total = {}
    for name, cells in parts:
        summary = summarize(cells)
        for macro, count in summary["macros"].items():
            macro_total[macro] = macro_total.get(macro, 0) + count
        macros = ", ".join(f"{count} x {macro}" for macro, count in
                           sorted(summary["macros"].items())) or "none"
        rows.append([name, summary["standard"], summary["flops"], f"{summary['area']:.1f}",
                     macros])
    standard_total = sum(row[1] for row in rows)
    if standard_total + sum(macro_total.values()) != hierarchy_total:
        raise ReportError(
            f"{STAT_FILE}: the parts add up to {standard_total + sum(macro_total.values())} "
            f"cells, the design hierarchy total is {hierarchy_total}")
    rows.append(["total", standard_total, sum(row[2] for row in rows),
                 f"{sum(float(row[3]) for row in rows):.1f}",
                 f"{sum(macro_total.values())} macros"])
    print_table(f"Cells per unit ({folder / STAT_FILE})",
                ["unit", "std cells", "flops", "std area um2", "macros"], rows)
    print_table("RAM macros", ["macro", "count"],
                [[macro, count] for macro, count in sorted(macro_total.items())]
                or [["none", 0]])
    return [name for name, _ in parts[1:]]


def check_run(folder, results):
    """The timing reports must come from the current netlist, not from an earlier run."""
    netlist = results / "1_synth.odb"
    if not netlist.is_file():
        raise ReportError(f"missing netlist {netlist}")
    # The flow leaves this file empty when it cannot read the period from the SDC, and ABC then
    # maps without a delay target.
    period = results / "clock_period.txt"
    if not period.is_file() or not period.read_text().strip():
        raise ReportError(f"no clock period for ABC in {period}")
    for name in (SETUP_FILE, HOLD_FILE, UNIT_FILE):
        path = folder / name
        if path.is_file() and path.stat().st_mtime < netlist.stat().st_mtime:
            raise ReportError(f"{path} is older than {netlist}, rerun syn/sta.tcl")


def report_timing(folder, path_count):
    setup = split_sections(read_report(folder, SETUP_FILE), SETUP_FILE)
    hold = split_sections(read_report(folder, HOLD_FILE), HOLD_FILE)
    setup_text = section(setup, "summary setup WC", SETUP_FILE)
    setup_summary = parse_summary(setup_text, SETUP_FILE, "max")
    hold_summary = parse_summary(section(hold, "summary hold BC", HOLD_FILE), HOLD_FILE, "min")
    slew = parse_value(setup_text, "max slew violations", SETUP_FILE, int)
    capacitance = parse_value(setup_text, "max capacitance violations", SETUP_FILE, int)

    print_table("Timing summary (ps)",
                ["check", "corner", "worst slack", "total negative slack",
                 "violating endpoints, any corner"], [
                    ["setup", "WC", f"{setup_summary['worst']:.1f}",
                     f"{setup_summary['tns']:.1f}", setup_summary["violations"]],
                    ["hold", "BC", f"{hold_summary['worst']:.1f}", f"{hold_summary['tns']:.1f}",
                     hold_summary["violations"]],
                ])
    print_table("Electrical checks", ["check", "violations"],
                [["max slew", slew], ["max capacitance", capacitance]])

    headers = ["slack", "arrival", "levels", "startpoint", "endpoint"]
    for title, sections, name, where in (
            ("Worst setup paths, WC (ps)", setup, "paths setup WC", SETUP_FILE),
            ("Worst register-to-register setup paths, WC (ps)", setup, "internal setup WC",
             SETUP_FILE),
            ("Worst hold paths, BC (ps)", hold, "paths hold BC", HOLD_FILE)):
        paths = worst_first(parse_paths(section(sections, name, where), f"{where}, {name}"))
        print_table(title, headers, path_rows(paths, path_count))
        if name == "internal setup WC":
            worst = paths[0]
            print(f"Logic of the worst register-to-register path: {' '.join(worst['logic'])}")
            print()


def report_macro_paths(folder, path_count):
    setup = split_sections(read_report(folder, SETUP_FILE), SETUP_FILE)
    title = next((title for title in setup if title.startswith("macro setup WC ")), None)
    if title is None:
        raise ReportError(f"{SETUP_FILE}: no section 'macro setup WC'")
    if int(title.split()[-1]) == 0:
        print("Worst register-to-register setup paths from RAM macro reads, WC (ps): no macros")
        print()
        return
    paths = worst_first(parse_paths(setup[title], f"{SETUP_FILE}, {title}"))
    print_table("Worst register-to-register setup paths from RAM macro reads, WC (ps)",
                ["slack", "arrival", "levels", "startpoint", "endpoint"],
                path_rows(paths, path_count))
    print(f"Logic of the worst one: {' '.join(paths[0]['logic'])}")
    print()


def report_units(folder, expected):
    sections = split_sections(read_report(folder, UNIT_FILE), UNIT_FILE)
    rows = []
    for name in expected:
        title = next((title for title in sections if title.startswith(f"unit {name} endpoints ")),
                     None)
        if title is None:
            raise ReportError(f"{UNIT_FILE}: no section for {name}")
        endpoints = int(title.split()[-1])
        if endpoints == 0:
            raise ReportError(f"{UNIT_FILE}: {name} has no register endpoints")
        paths = {}
        for check in ("setup WC", "internal WC", "hold BC"):
            where = f"{UNIT_FILE}, {name} {check}"
            found = parse_paths(section(sections, f"unit {name} {check}", UNIT_FILE), where,
                                expected=1 if check == "internal WC" else None)
            paths[check] = worst_first(found)[0]
        internal = paths["internal WC"]
        rows.append([name, endpoints, f"{paths['setup WC']['slack']:.1f}",
                     f"{internal['slack']:.1f}", internal["levels"], internal["start"],
                     internal["end"], f"{paths['hold BC']['slack']:.1f}"])
    print_table("Worst paths into each unit's registers and macros (ps)",
                ["unit", "endpoints", "setup WC", "reg-to-reg WC", "levels",
                 "reg-to-reg startpoint", "reg-to-reg endpoint", "hold BC"], rows)


def main():
    parser = argparse.ArgumentParser(
        description="Summarize the synthesis and pre-placement timing reports of the flow.")
    parser.add_argument("work_home", type=Path, help="WORK_HOME of the flow run")
    parser.add_argument("--design", default=TOP, help="DESIGN_NAME of the run")
    parser.add_argument("--size", choices=SIZE_VARIANTS, default="default",
                        help="TT_SIZE of the run")
    parser.add_argument("--paths", type=int, default=10, help="worst paths to list")
    args = parser.parse_args()

    run = Path(PLATFORM) / args.design / SIZE_VARIANTS[args.size]
    folder = args.work_home / "reports" / run
    try:
        check_run(folder, args.work_home / "results" / run)
        parts = report_cells(folder, args.design)
        report_timing(folder, args.paths)
        report_macro_paths(folder, args.paths)
        report_units(folder, parts if args.design == TOP else [args.design])
    except ReportError as error:
        print(f"report_synth: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
