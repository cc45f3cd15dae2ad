#!/usr/bin/env python3
import argparse
import importlib.util
import inspect
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "unit"))
import run_tests  # noqa: E402
import run_unit  # noqa: E402


def load_runner(path, name):
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# BLOCKS
# Each block has its own test runners, input lists and results folder. The shared RTL modules
# count in both.
BLOCKS = {
    "tcu": {"lists": ROOT / "dv" / "coverage", "results": "cov",
            "runners": [("tb/", run_tests, "tb"), ("unit/", run_unit, "unit")],
            "known": run_tests,
            "sources": ["rtl/*.sv", "rtl/*.svh", "rtl/*.f", "dv/tb/*", "dv/model/*.[ch]",
                        "dv/unit/*/*.sv*", "formal/*_sva.sv"]},
    "calo": {"lists": ROOT / "dv" / "calo" / "coverage", "results": "calo/cov",
             "runners": [("calo/", "dv/calo/run_tests.py", "calo/calo_tb"),
                         ("calo_unit/", "dv/calo/unit/run_unit.py", "calo_unit")],
             "known": "dv/calo/run_tests.py",
             "sources": ["rtl/*.sv", "rtl/*.svh", "rtl/*.f", "dv/calo/tb/*", "dv/tb/tt_tb_random.svh",
                         "dv/tb/tt_tb_errors.cpp",
                         "dv/calo/model/*.[ch]", "dv/calo/unit/*.sv", "dv/calo/unit/*.c",
                         "formal/*_sva.sv"]},
}
LISTS = BLOCKS["tcu"]["lists"]

TARGETS = {"line": 90.0, "branch": 90.0}

# Verilator 5.052 files the arms of an if/else-if chain and the items of a case as line points
# with these comments, so they count as branches as well as lines.
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


# TEST DATA
# The simulators of make test are built from the block's sources, so data from an older
# simulator is stale. Python caches are left out, because this script writes them when it
# imports the runners.
def expected(block, build):
    """Every test of make test with its simulator, data file and failure file."""
    tests = []
    for prefix, runner, folder in block["runners"]:
        takes_long = len(inspect.signature(runner.test_list).parameters) == 2
        cases = runner.test_list(False, []) if takes_long else runner.test_list([])
        tests += [(prefix + test[0], runner.coverage_files(test, build / folder))
                  for test in cases]
    return tests


def collect(block, build, errors):
    """Data files of the tests that passed in make test on the present simulators."""
    sources = [path for pattern in block["sources"] for path in ROOT.glob(pattern)
               if path.is_file()]
    newest = max(sources, key=lambda path: path.stat().st_mtime)
    known = block["known"].read_known_issues()
    tests = expected(block, build)
    files, stale_simulators, known_failures = [], set(), 0
    for test_id, (simulator, data, failed) in tests:
        built = simulator.stat().st_mtime if simulator.exists() else None
        if built is None or built < newest.stat().st_mtime:
            stale_simulators.add(simulator)
        elif data.exists() and data.stat().st_mtime >= built:
            files.append(data)
        elif failed.exists() and failed.stat().st_mtime >= built:
            reason = failed.read_text(errors="replace").strip()
            top = block["runners"][0][0]
            listed = test_id.startswith(top) and \
                block["known"].known_reason(known, test_id[len(top):])
            if listed:
                print(f"KNOWN {test_id}: failed in make test, not counted: {reason}")
                known_failures += 1
            else:
                errors.append(f"{test_id}: failed in make test: {reason}")
        elif data.exists() or failed.exists():
            errors.append(f"{test_id}: data older than its simulator")
        else:
            errors.append(f"{test_id}: no data, the test did not run on this simulator")

    for simulator in sorted(stale_simulators):
        count = sum(entry[1][0] == simulator for entry in tests)
        state = "missing" if not simulator.exists() else \
            f"older than {newest.relative_to(ROOT)}"
        errors.append(f"{simulator} {state}, no data for {count} of its tests")
    print(f"{len(files)} of {len(tests)} tests counted, {known_failures} known issues left out")
    return files


def merge(files, root):
    tool = shutil.which("verilator_coverage")
    if tool is None:
        return None, "verilator_coverage not found"
    merged = root / "merged.dat"
    merged.unlink(missing_ok=True)
    with open(root / "merge.log", "w") as log:
        code = subprocess.run([tool, "--write", str(merged)] + [str(f) for f in files],
                              stdout=log, stderr=subprocess.STDOUT).returncode
    return (merged, "") if code == 0 else (None, f"verilator_coverage exited with {code}")


# INPUT LISTS
def read_list(name, pattern, errors):
    path = LISTS / name
    if not path.exists():
        errors.append(f"{path.relative_to(ROOT)} missing")
        return []
    entries = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.strip() and not text.startswith("#"):
            match = re.match(pattern, text.strip())
            if match:
                entries.append((f"{name}:{number}",) + match.groups())
            else:
                errors.append(f"{name}:{number}: not understood: {text.strip()}")
    return entries


def read_exclusions(errors):
    exclusions = []
    for where, name, first, last, text, _ in read_list(
            "exclusions.txt", r'(\S+)\s+(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(\S.*)$', errors):
        path = (ROOT / name).resolve()
        first, last = int(first), int(last or first)
        lines = path.read_text().splitlines() if path.parent == RTL and path.is_file() else []
        if not first <= last <= len(lines):
            errors.append(f"{where}: lines {first}-{last} not in an RTL file {name}")
        elif text not in lines[first - 1]:
            # A guard against edits that move the lines
            errors.append(f"{where}: line {first} of {name} no longer reads \"{text}\"")
        else:
            exclusions.append({"where": where, "file": str(path), "lines": range(first, last + 1),
                               "used": False})
    return exclusions


# COVERAGE DATABASE
def read_points(path, errors):
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            if not text.startswith("#"):
                errors.append(f"{path.name}:{number}: not understood")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        yield fields, int(match.group(2))


def measure(points, exclusions):
    lines, branches, covers = defaultdict(int), defaultdict(int), defaultdict(int)
    for fields, count in points:
        kind, comment = fields.get("t"), fields.get("o")
        if kind == "user":
            covers[(fields.get("page", "").split("/")[-1].split("__")[0], comment)] += count
            continue
        path = os.path.realpath(fields.get("f", ""))
        if Path(path).parent != RTL or not path.endswith(".sv"):
            continue
        for span in fields.get("S", "").split(","):
            first, _, last = span.partition("-")
            if first.isdigit():
                for line in range(int(first), int(last or first) + 1):
                    lines[(path, line)] += count
        if kind == "branch" or comment in BRANCH_COMMENTS:
            branches[(path, int(fields.get("l", 0)), fields.get("n"), kind, comment)] += count

    figures = {}
    for name, counts in (("line", lines), ("branch", branches)):
        kept = {}
        for key, count in counts.items():
            hits = [e for e in exclusions if e["file"] == key[0] and key[1] in e["lines"]]
            for entry in hits:
                entry["used"] = True
            if not hits:
                kept[key] = count
        missed = sorted((Path(k[0]).name, k[1]) for k, count in kept.items() if count == 0)
        figures[name] = (len(kept) - len(missed), len(kept), len(counts) - len(kept), missed)
    return figures, covers


def main():
    parser = argparse.ArgumentParser(description="Measure line, branch and cover-point coverage.")
    parser.add_argument("--build", default=str(ROOT / "build"),
                        help="build folder of make test, whose cov folder takes the results")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="tcu")
    args = parser.parse_args()
    global LISTS
    block = BLOCKS[args.block]
    if isinstance(block["known"], str):
        runners = []
        for number, (prefix, path, folder) in enumerate(block["runners"]):
            runners.append((prefix, load_runner(ROOT / path, f"calo_runner_{number}"), folder))
        block["runners"] = runners
        block["known"] = runners[0][1]
    LISTS = block["lists"]
    build = Path(args.build).resolve()
    root = build / block["results"]
    root.mkdir(parents=True, exist_ok=True)
    errors = []
    known = dict(e[1:] for e in read_list("known_shortfalls.txt", r"(\S+):\s*(\S.*)$", errors))
    exclusions = read_exclusions(errors)
    cover_points = read_list("cover_points.txt", r"(\S+)\s+(-|\w+\.\w+)\s+(\S.*)$", errors)

    # TEST DATA
    # make test leaves the data of every test that passed. A test that failed as a listed known
    # issue is left out, and every other test without fresh data is an error.
    files = collect(block, build, errors)
    if files:
        merged, failure = merge(files, root)
    else:
        failure = f"no data of make test in {build}, run make test with the same BUILD first"

    # FIGURES
    report, checks = [], []
    if failure:
        report.append(f"no coverage figures: {failure}")
        checks = [(name, False) for name in ("line", "branch", "cover points")]
    else:
        figures, covers = measure(list(read_points(merged, errors)), exclusions)
        errors += [f"{e['where']}: excludes no coverage point" for e in exclusions if not e["used"]]
        for name, (hit, total, excluded, missed) in figures.items():
            ratio = 100.0 * hit / total if total else 0.0
            checks.append((name, total > 0 and ratio >= TARGETS[name]))
            report.append(f"{name}: {ratio:.1f}% ({hit} of {total}, {excluded} excluded), "
                          f"target {TARGETS[name]:.0f}%")
            for file in sorted({file for file, _ in missed}):
                numbers = sorted({line for f, line in missed if f == file})
                report.append(f"  missed in {file}: {' '.join(map(str, numbers))}")
        for _, name, prop, _ in cover_points:
            count = covers.pop(tuple(prop.split(".")), None)
            checks.append((name, bool(count)))
            state = "no property" if prop == "-" else "not compiled" if count is None else \
                f"{count} hits"
            report.append(f"  {name:28} {prop:40} {state}")
        report += [f"  {'(not in the plan)':28} {'.'.join(key):40} {count}"
                   for key, count in sorted(covers.items())]
        errors += [f"known_shortfalls.txt: {name} is no check" for name in known
                   if name not in dict(checks)]

    # VERDICT
    for name, ok in checks:
        note = "" if name not in known else " (still in known_shortfalls.txt)" if ok else \
            f": {known[name]}"
        report.append(f"{'PASS' if ok else 'KNOWN' if name in known else 'FAIL'} {name}{note}")
    report += [f"FAIL {error}" for error in errors]
    passed = sum(ok for _, ok in checks)
    failed = sum(not ok and name not in known for name, ok in checks) + len(errors)
    report.append(f"{passed} passed, {failed} failed")
    (root / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
