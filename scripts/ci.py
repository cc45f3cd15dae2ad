#!/usr/bin/env python3
"""Run every CI check in turn and print one closing count line."""

import re
import subprocess
import sys

CHECKS = ["lint-verilator", "lint-slang", "elab", "model-selftest"]
COUNTED = ["test", "coverage", "formal", "mutants"]
TOTAL = re.compile(r"^(\d+) passed, (\d+) failed")  # only unindented closing lines


def run(target):
    print(f"=== make {target}", flush=True)
    proc = subprocess.run(["make", "--no-print-directory", target], stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    sys.stdout.write(proc.stdout)
    return proc.returncode, proc.stdout


def main():
    passed = 0
    failed = 0
    for target in CHECKS:
        code, _ = run(target)
        if code == 0:
            passed += 1
        else:
            failed += 1
            print(f"FAIL make {target} (exit {code})")
    for target in COUNTED:
        code, out = run(target)
        counts = [TOTAL.match(line) for line in out.splitlines()]
        counts = [m for m in counts if m]
        if not counts:
            failed += 1
            print(f"FAIL make {target}: no closing count line (exit {code})")
            continue
        passed += sum(int(m.group(1)) for m in counts)
        failed += sum(int(m.group(2)) for m in counts)
        if code != 0 and sum(int(m.group(2)) for m in counts) == 0:
            failed += 1
            print(f"FAIL make {target} exited {code}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
