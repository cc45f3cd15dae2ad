#!/usr/bin/env python3
import argparse
import concurrent.futures
import contextlib
import os
import re
import shutil
import subprocess
import sys
import threading
from collections import defaultdict, deque
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
LISTS = ROOT / "dv" / "coverage"
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "unit"))
import run_tests  # noqa: E402
import run_unit  # noqa: E402

TARGETS = {"line": 90.0, "branch": 90.0}

# Verilator 5.052 files the arms of an if/else-if chain and the items of a case as line points
# with these comments, so they count as branches as well as lines.
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


# JOB LIMIT
class Jobs:
    """Builds of two jobs and test runs of one share one limit, served in the order asked."""

    def __init__(self, limit):
        self.limit = max(1, limit)
        self.free = self.limit
        self.queue = deque()
        self.changed = threading.Condition()

    @contextlib.contextmanager
    def take(self, count):
        count = min(count, self.limit)
        turn = object()
        with self.changed:
            self.queue.append(turn)
            self.changed.wait_for(lambda: self.queue[0] is turn and self.free >= count)
            self.queue.popleft()
            self.free -= count
            self.changed.notify_all()
        try:
            yield
        finally:
            with self.changed:
                self.free += count
                self.changed.notify_all()


# BUILD AND RUN
def build(key, root, jobs):
    with jobs.take(2):
        if key[0] == "tb":
            return run_tests.build_variant(key[1], root / "tb", 2)
        ok, log = run_unit.build(key[0], key[1], root / "unit")
        return ok, f"see {log}"


# Every test runs in a folder of its own, where its simulator writes its own coverage.dat.
def run_test(top, test, root, jobs):
    folder = root / "runs" / (("tb_" if top else "unit_") + test[0].replace("/", "_"))
    sim = f"{test[1]}/{run_tests.SIM_BINARY}" if top else f"{test[1]}_{test[2]}/sim"
    shutil.rmtree(folder, ignore_errors=True)
    (folder / sim).parent.mkdir(parents=True)
    (folder / sim).symlink_to(root / ("tb" if top else "unit") / sim)
    with jobs.take(1):
        result = run_tests.run_one(test, folder) if top else run_unit.run_one(*test, folder)
    data = folder / test[1] / "logs" / "coverage.dat" if top else folder / "coverage.dat"
    return ("tb/" if top else "unit/") + test[0], result[1], result[2], result[3], data


def build_and_run(root, jobs):
    tests = defaultdict(list)
    for test in run_tests.test_list(False, []):
        tests[("tb", test[1])].append(test)
    for test in run_unit.test_list([]):
        tests[(test[1], test[2])].append(test)
    verilator = shutil.which(os.environ.get("VERILATOR", "verilator"))
    if verilator is None:
        return None, "verilator not found"
    wrapper = root / "verilator_cov"
    wrapper.write_text(f"#!/bin/sh\nexec {verilator} --coverage-line --coverage-user \"$@\" "
                       "-MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0'\n")
    wrapper.chmod(0o755)
    os.environ["VERILATOR"] = run_unit.VERILATOR = str(wrapper)

    # The tests of a build start as soon as it is done.
    runs, results, failed = [], [], []
    limit = Jobs(jobs)
    with concurrent.futures.ThreadPoolExecutor(len(tests)) as builders, \
            concurrent.futures.ThreadPoolExecutor(limit.limit) as runners:
        builds = {builders.submit(build, key, root, limit): key for key in sorted(tests)}
        for future in concurrent.futures.as_completed(builds):
            key = builds[future]
            ok, note = future.result()
            print(f"BUILD {'ok' if ok else 'FAILED'} {key[0]}/{key[1]}", flush=True)
            if not ok:
                failed.append("/".join(key))
                top = key[0] == "tb"
                results += [(("tb/" if top else "unit/") + test[0], False, f"not built, {note}",
                             0.0, None) for test in tests[key]]
                continue
            runs += [runners.submit(run_test, key[0] == "tb", test, root, limit)
                     for test in tests[key]]
        results += [future.result() for future in runs]
    return results, "build failed: " + ", ".join(failed) if failed else ""


def merge(files, root):
    tool = shutil.which("verilator_coverage")
    if tool is None:
        return None, "verilator_coverage not found"
    merged = root / "merged.dat"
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
    parser.add_argument("--build", default=str(ROOT / "build" / "cov"), help="build folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()
    root = Path(args.build).resolve()
    root.mkdir(parents=True, exist_ok=True)
    errors = []
    known = dict(e[1:] for e in read_list("known_shortfalls.txt", r"(\S+):\s*(\S.*)$", errors))
    exclusions = read_exclusions(errors)
    cover_points = read_list("cover_points.txt", r"(\S+)\s+(-|\w+\.\w+)\s+(\S.*)$", errors)

    # TESTS
    # Every test of make test runs here once, on the instrumented builds, and its verdict counts
    # as in make test. A top-level test in known_issues.txt fails as a known issue.
    results, failure = build_and_run(root, args.jobs)
    known_tests = run_tests.read_known_issues()
    tests_passed = tests_failed = tests_known = 0
    files = []
    for test_id, ok, reason, elapsed, data in results or []:
        listed = test_id.startswith("tb/") and run_tests.known_reason(known_tests, test_id[3:])
        verdict = run_tests.print_verdict(test_id, ok, reason, elapsed, listed)
        tests_passed += verdict == "pass"
        tests_known += verdict == "known"
        tests_failed += verdict == "fail"
        if ok:
            if data.exists():
                files.append(data)
            else:
                errors.append(f"{test_id}: no coverage data")
    if results is not None:
        print(f"{tests_passed} tests passed, {tests_failed} failed, {tests_known} known issues")
        print(f"{len(files)} of {len(results)} tests counted")
        if not failure:
            merged, failure = merge(files, root) if files else (None, "no test data")

    # FIGURES
    report, checks = [], []
    if results is None or failure:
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
    passed = sum(ok for _, ok in checks) + tests_passed
    failed = sum(not ok and name not in known for name, ok in checks) + len(errors) + tests_failed
    report.append(f"{passed} passed, {failed} failed")
    (root / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
