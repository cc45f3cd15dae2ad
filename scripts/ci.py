#!/usr/bin/env python3
"""Run every CI check and print one closing count line."""

import argparse
import csv
import os
import re
import subprocess
import sys
import tempfile
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutants  # noqa: E402

TOTAL = re.compile(r"^(\d+) passed, (\d+) failed")  # only unindented closing lines
CHECKS = ["lint-verilator", "lint-slang", "elab", "model-selftest"]
FORMAL_JOBS = 3


# STAGES
# make test runs the optimised builds that users run, and make coverage the same tests again on
# instrumented builds, so the two share the jobs side by side.
def stages(jobs):
    """Make commands in the order they start, with the jobs each runs and whether it counts."""
    share = max(2, jobs // 2)
    plan = [([target], 1, False) for target in CHECKS]
    plan.append((["test", f"TEST_JOBS={share}"], share, True))
    plan.append((["coverage", f"COVERAGE_JOBS={share}"], share, True))
    formal = min(FORMAL_JOBS, jobs)
    plan.append((["formal", f"FORMAL_JOBS={formal}"], formal, True))
    # One make a mutant, so that mutants fill the jobs that the other stages leave.
    try:
        ids = [row["id"] for row in mutants.run_order(mutants.read_table())]
    except (OSError, csv.Error, KeyError) as error:
        print(f"mutant table not read: {error}")
        ids = []
    if not ids:
        plan.append((["mutants"], 2, True))
    plan += [(["mutants", f"MUTANT_IDS={name}", "MUTANT_JOBS=1"], 2, True) for name in ids]
    return plan


def start(command):
    output = tempfile.TemporaryFile("w+")
    process = subprocess.Popen(["make", "--no-print-directory"] + command, stdout=output,
                               stderr=subprocess.STDOUT, text=True)
    return process, output, time.monotonic()


def verdict(command, counted, code, out):
    """Passed and failed counts of one finished make."""
    target = " ".join(command)
    if not counted:
        if code == 0:
            return 1, 0
        print(f"FAIL make {target} (exit {code})")
        return 0, 1
    counts = [m for m in (TOTAL.match(line) for line in out.splitlines()) if m]
    if not counts:
        print(f"FAIL make {target}: no closing count line (exit {code})")
        return 0, 1
    passed = sum(int(m.group(1)) for m in counts)
    failed = sum(int(m.group(2)) for m in counts)
    if code != 0 and failed == 0:
        print(f"FAIL make {target} exited {code}")
        failed = 1
    return passed, failed


def main():
    parser = argparse.ArgumentParser(description="Run the CI checks within one job limit.")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()
    jobs = max(1, args.jobs)
    pending = stages(jobs)
    running = []
    free = jobs
    passed = failed = 0

    # A stage starts in its turn once its jobs are free, and one larger than the limit runs alone.
    while pending or running:
        while pending and min(pending[0][1], jobs) <= free:
            command, weight, counted = pending.pop(0)
            free -= min(weight, jobs)
            running.append((command, weight, counted) + start(command))
        time.sleep(1)
        for entry in [entry for entry in running if entry[3].poll() is not None]:
            command, weight, counted, process, output, began = entry
            running.remove(entry)
            free += min(weight, jobs)
            output.seek(0)
            out = output.read()
            output.close()
            print(f"=== make {' '.join(command)} ({time.monotonic() - began:.0f} s)")
            sys.stdout.write(out)
            stage_passed, stage_failed = verdict(command, counted, process.returncode, out)
            passed += stage_passed
            failed += stage_failed
            sys.stdout.flush()
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
