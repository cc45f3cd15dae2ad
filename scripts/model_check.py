#!/usr/bin/env python3
"""Check the Murphi protocol models with rumur at each configured size."""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# model, configuration name, constant overrides
RUNS = [
    ("tt_tokens.m", "three-tokens-two-returns", {"NTOK": 3, "MAXRET": 2, "NXID": 2}),
    ("tt_tokens.m", "four-tokens-one-return", {"NTOK": 4, "MAXRET": 1, "NXID": 1}),
]


def configure(text, overrides):
    for name, value in overrides.items():
        text, count = re.subn(rf"^(\s*{name}:\s*)\d+;", rf"\g<1>{value};", text, flags=re.M)
        if count != 1:
            raise SystemExit(f"constant {name} not found exactly once")
    return text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=300)
    args = parser.parse_args()
    passed = failed = 0
    for model, name, overrides in RUNS:
        base = os.path.join(args.build, name)
        with open(os.path.join(ROOT, "model", model)) as handle:
            text = configure(handle.read(), overrides)
        with open(base + ".m", "w") as handle:
            handle.write(text)
        ok = False
        try:
            subprocess.run(["rumur", base + ".m", "--output", base + ".c"], check=True)
            subprocess.run(["cc", "-O2", "-mcx16", "-o", base, base + ".c", "-lpthread"],
                           check=True)
            result = subprocess.run([base], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    text=True, timeout=args.timeout)
            states = re.search(r"(\d+) states, (\d+) rules fired in (\d+)s", result.stdout)
            ok = result.returncode == 0 and "No error found" in result.stdout and states
            print(f"{name}: {'no error' if ok else 'FAILED'}"
                  f"{', ' + states.group(0) if states else ''}")
            if not ok:
                print(result.stdout[-3000:])
        except subprocess.TimeoutExpired:
            print(f"{name}: FAILED, did not finish within {args.timeout} s")
        except (subprocess.CalledProcessError, FileNotFoundError) as error:
            print(f"{name}: FAILED, {error}")
        passed += bool(ok)
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
