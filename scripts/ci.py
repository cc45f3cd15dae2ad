#!/usr/bin/env python3
"""Run every CI check and print one closing count line."""

import argparse
import csv
import os
import re
import shutil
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
# make test keeps the coverage data of its runs and make coverage reads it, so coverage waits
# for test. The longest chains start first, the mutants go costliest first, and the short
# checks fill the jobs that are left over.
def stages(jobs):
    """Make commands in the order they start: jobs, whether it counts, stage it waits for."""
    share = max(2, jobs // 2)
    formal = max(1, min(FORMAL_JOBS, jobs - share))
    plan = [(["test", f"TEST_JOBS={share}"], share, True, None),
            (["coverage"], 1, True, "test"),
            (["formal", f"FORMAL_JOBS={formal}"], formal, True, None)]
    plan += [([target], 1, False, None) for target in CHECKS]
    # One make a mutant, so that mutants fill the jobs that the other stages leave.
    try:
        ids = [row["id"] for row in mutants.run_order(mutants.read_table())]
    except (OSError, csv.Error, KeyError) as error:
        print(f"mutant table not read: {error}")
        ids = []
    if not ids:
        plan.append((["mutants"], 2, True, None))
    plan += [(["mutants", f"MUTANT_IDS={name}", "MUTANT_JOBS=1"], 2, True, None) for name in ids]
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
    # A full disk shows only as failed builds, so the room at the start goes into the log.
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    print(f"jobs {jobs}, disk free {shutil.disk_usage(root).free / 2**30:.1f} GiB")
    pending = stages(jobs)
    running = []
    finished = set()
    free = jobs
    passed = failed = 0

    # Stages start in their turn once their jobs are free, and one larger than the limit runs
    # alone. A stage waiting for another to end, pass or fail, lets the next ones go ahead.
    while pending or running:
        for entry in list(pending):
            command, weight, counted, after = entry
            if after is not None and after not in finished:
                continue
            if min(weight, jobs) > free:
                break
            pending.remove(entry)
            free -= min(weight, jobs)
            running.append((command, weight, counted) + start(command))
        time.sleep(1)
        for entry in [entry for entry in running if entry[3].poll() is not None]:
            command, weight, counted, process, output, began = entry
            running.remove(entry)
            finished.add(command[0])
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
