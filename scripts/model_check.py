#!/usr/bin/env python3
"""Check the Murphi protocol models with rumur at each configured size."""

import argparse
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# model, configuration name, constant overrides
RUNS = [
    ("tt_tokens.m", "three-tokens-two-returns", {"NTOK": 3, "MAXRET": 2, "NXID": 2}),
    ("tt_tokens.m", "four-tokens-one-return", {"NTOK": 4, "MAXRET": 1, "NXID": 1}),
]

# DELIBERATE TEST BUGS
# These are deliberate test bugs. Each entry plants one in a copy of the model under the build
# folder, never in model/, and that copy must give a counterexample for the named check.
#
# | name                      | bug                                               |
# |---------------------------|---------------------------------------------------|
# | return_frees_at_once      | a valid return frees its token at once            |
# | no_deadtime_response_rule | deadtime has no response rule                     |
# | response_issued_late      | a response is issued one crossing after its check |
FAULTS = [
    ("return_frees_at_once", "tt_tokens.m", "three-tokens-two-returns",
     "    if fifo_cnt = 0 then\n      push_free(t);\n    else\n      append(MARK, t);\n    endif;\n",
     "    push_free(t);\n",
     'invariant "every queued entry holds its token"'),
    ("no_deadtime_response_rule", "tt_tokens.m", "four-tokens-one-return",
     " &\n             !(responses_waiting() & recent[1] & recent[2])",
     "",
     'assertion "response bound missed"'),
    ("response_issued_late", "tt_tokens.m", "four-tokens-one-return",
     "elsif !slot_initiate then",
     "elsif !slot_initiate & fifo[0].age > 2 then",
     'assertion "response bound missed"'),
]

STATES = re.compile(r"(\d+) states, (\d+) rules fired in (\d+)s")
FAILURE = re.compile(r'invariant "([^"]+)" failed|Assertion failed: .*?:[\d.\-]+: (.+)')


def configure(text, overrides):
    for name, value in overrides.items():
        text, count = re.subn(rf"^(\s*{name}:\s*)\d+;", rf"\g<1>{value};", text, flags=re.M)
        if count != 1:
            raise SystemExit(f"constant {name} not found exactly once")
    return text


def verify(base, text, timeout, threads=0):
    """Write, build and run one model and return the verifier's exit code and output."""
    with open(base + ".m", "w") as handle:
        handle.write(text)
    subprocess.run(["rumur", base + ".m", "--output", base + ".c"]
                   + (["--threads", str(threads)] if threads else []), check=True)
    subprocess.run(["cc", "-O2", "-mcx16", "-o", base, base + ".c", "-lpthread"], check=True)
    result = subprocess.run([base], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, timeout=timeout)
    with open(base + ".log", "w") as handle:
        handle.write(result.stdout)
    return result.returncode, result.stdout


def run_models(args):
    passed = failed = 0
    for model, name, overrides in RUNS:
        base = os.path.join(args.build, name)
        with open(os.path.join(ROOT, "model", model)) as handle:
            text = configure(handle.read(), overrides)
        ok = False
        try:
            code, output = verify(base, text, args.timeout)
            states = STATES.search(output)
            ok = code == 0 and "No error found" in output and states
            print(f"{name}: {'no error' if ok else 'FAILED'}"
                  f"{', ' + states.group(0) if states else ''}")
            if not ok:
                print(output[-3000:])
        except subprocess.TimeoutExpired:
            print(f"{name}: FAILED, did not finish within {args.timeout} s")
        except (subprocess.CalledProcessError, FileNotFoundError) as error:
            print(f"{name}: FAILED, {error}")
        passed += bool(ok)
        failed += not ok
    return passed, failed


def check_fault(args, fault):
    """Return whether the weakened copy gave the expected counterexample, and what it gave."""
    name, model, configuration, original, weakened, expected = fault
    with open(os.path.join(ROOT, "model", model)) as handle:
        text = handle.read()
    if text.count(original) != 1:
        return False, f"text to replace found {text.count(original)} times in {model}, not once"
    overrides = next(o for m, n, o in RUNS if m == model and n == configuration)
    text = configure(text.replace(original, weakened), overrides)

    # One thread keeps the search order, and so the trace, the same from run to run.
    os.makedirs(os.path.join(args.build, "faults"), exist_ok=True)
    base = os.path.join(args.build, "faults", name)
    try:
        code, output = verify(base, text, args.timeout, threads=1)
    except subprocess.TimeoutExpired:
        return False, f"no result on {configuration} within {args.timeout} s"
    except (subprocess.CalledProcessError, FileNotFoundError) as error:
        return False, f"not built, {error}"

    states = STATES.search(output)
    failure = FAILURE.search(output)
    if code == 0 or failure is None or states is None:
        summary = states.group(0) if states else f"exit code {code}"
        return False, f"no counterexample on {configuration}, {summary}, see {base}.log"
    found = (f'invariant "{failure.group(1)}"' if failure.group(1)
             else f'assertion "{failure.group(2).strip()}"')
    depth = len(re.findall(r"^Rule .* fired\.$", output, flags=re.M))
    detail = (f"{found} failed on {configuration} after {depth} crossings, "
              f"{states.group(1)} states, see {base}.log")
    if found != expected:
        return False, f"{detail}, expected {expected}"
    return True, detail


def run_faults(args):
    passed = failed = 0
    for fault in FAULTS:
        start = time.time()
        caught, detail = check_fault(args, fault)
        elapsed = time.time() - start
        if caught:
            passed += 1
            print(f"PASS fault {fault[0]} caught ({elapsed:.0f} s): {detail}")
        else:
            failed += 1
            print(f"FAIL fault {fault[0]} not caught ({elapsed:.0f} s): {detail}")
        sys.stdout.flush()
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--faults", action="store_true",
                        help="run copies of the model with the deliberate test bugs")
    args = parser.parse_args()
    passed, failed = run_faults(args) if args.faults else run_models(args)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
