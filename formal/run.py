#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"
SBY = os.environ.get("SBY", "sby")

# PROOFS: sby file, tasks run by default, wall-clock limit in seconds per task
PROOFS = [
    ("tt_token_formal.sby", ["prove", "prove16", "cover"], 600),
    ("tt_cmd_resp_formal.sby", ["prove", "cover"], 600),
]

# DELIBERATE TEST BUGS
# These are deliberate test bugs. Each entry plants one in a copy of the RTL under the build
# folder, never in rtl/. Its tasks run in order until one fails with a trace from reset, which
# is the only result that counts as caught. A task that passes, errors, runs out of time or
# stays undecided (an induction step that fails without a trace) catches nothing.
#
# | name                 | file             | bug                                              |
# |----------------------|------------------|--------------------------------------------------|
# | release_not_pushed   | tt_token.sv      | a retired marker frees the row but not the token |
# | marked_row_freed     | tt_token.sv      | a marked return writes a free row                |
# | null_token_forgotten | tt_token.sv      | allocated count starts at 0 after init           |
# | refill_keeps_pointer | tt_token_free.sv | a head refill does not advance the read pointer  |
# | head_bypass_late     | tt_cmd_resp.sv   | a write into a one-entry FIFO replaces the head  |
# | issue_in_initiate    | tt_cmd_resp.sv   | a response is popped in an Initiate slot         |
# | room_margin_short    | tt_cmd_resp.sv   | room margin of 2 entries instead of 6            |
#
# The room margin matters only when the FIFO is nearly full, about 86 crossings from reset,
# which is beyond the bmc task, so that bug also runs the deep task.
FAULTS = [
    ("release_not_pushed", "tt_token_formal.sby", "tt_token.sv",
     "assign free_push = return_free || release_write;",
     "assign free_push = return_free;", ["prove", "bmc"]),
    ("marked_row_freed", "tt_token_formal.sby", "tt_token.sv",
     "      return_row          = row;\n",
     "", ["prove", "bmc"]),
    ("null_token_forgotten", "tt_token_formal.sby", "tt_token.sv",
     "allocated_q <= COUNT_BITS'(1);",
     "allocated_q <= COUNT_BITS'(0);", ["prove", "bmc"]),
    ("refill_keeps_pointer", "tt_token_formal.sby", "tt_token_free.sv",
     "      end else if (refill) begin\n        read_ptr_q <= read_ptr_q + 1'b1;",
     "      end else if (refill) begin\n        read_ptr_q <= read_ptr_q;", ["prove", "bmc"]),
    ("head_bypass_late", "tt_cmd_resp_formal.sby", "tt_cmd_resp.sv",
     "if (fifo_write && (count_q == '0)) begin",
     "if (fifo_write && (count_q <= COUNT_BITS'(1))) begin", ["prove", "bmc"]),
    ("issue_in_initiate", "tt_cmd_resp_formal.sby", "tt_cmd_resp.sv",
     "head_valid_q && !head_is_marker && !slot_initiate_i;",
     "head_valid_q && !head_is_marker;", ["prove", "bmc"]),
    ("room_margin_short", "tt_cmd_resp_formal.sby", "tt_cmd_resp.sv",
     "localparam int unsigned ROOM_MARGIN = 6;",
     "localparam int unsigned ROOM_MARGIN = 2;", ["prove", "bmc", "deep"]),
]

# wall-clock limit in seconds per task of a fault run
FAULT_LIMITS = {"prove": 900, "bmc": 900, "deep": 1800}


def parse_args():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs of the block.")
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"), help="build folder")
    parser.add_argument("--faults", action="store_true",
                        help="run the proofs on copies with the deliberate test bugs")
    parser.add_argument("--only", action="append", default=[], help="run only these names")
    parser.add_argument("--tasks", nargs="+", help="sby tasks to run instead of the defaults")
    parser.add_argument("--limit", type=int, help="wall-clock limit in seconds per task")
    parser.add_argument("--jobs", type=int, default=2,
                        help="tasks run at once, a prove task runs two solver processes")
    return parser.parse_args()


def run_sby(sby_dir, sby_file, task, work, limit):
    """Run one task and return its status word: PASS, FAIL, UNKNOWN, ERROR or TIMEOUT."""
    log = work.parent / (work.name + ".log")
    cmd = [SBY, "-f", "-d", str(work), sby_file, task]
    try:
        with open(log, "w") as out:
            process = subprocess.Popen(cmd, cwd=sby_dir, stdout=out, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            try:
                code = process.wait(timeout=limit)
            except subprocess.TimeoutExpired:
                # The solvers run below sby, so the whole session is stopped.
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return "TIMEOUT", log
    except OSError as error:
        log.write_text(f"{error}\n")
        return "ERROR", log
    text = log.read_text(errors="replace")
    for word in ("PASS", "FAIL", "UNKNOWN", "ERROR"):
        if f"DONE ({word}" in text:
            if word == "PASS" and code != 0:
                return "ERROR", log
            return word, log
    return "ERROR", log


def run_proofs(args, build):
    jobs = []
    for sby_file, tasks, limit in PROOFS:
        name = sby_file[:-len(".sby")]
        if args.only and name not in args.only:
            continue
        for task in args.tasks or tasks:
            jobs.append((f"{name}/{task}", sby_file, task, build / f"{name}_{task}",
                         args.limit or limit))

    passed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for label, sby_file, task, work, limit in jobs:
            futures[pool.submit(timed, run_sby, FORMAL, sby_file, task, work, limit)] = label
        for future in concurrent.futures.as_completed(futures):
            (status, log), elapsed = future.result()
            label = futures[future]
            if status == "PASS":
                passed += 1
                print(f"PASS {label} ({elapsed:.0f} s)")
            else:
                failed += 1
                print(f"FAIL {label} ({elapsed:.0f} s): {status}, see {log}")
            sys.stdout.flush()
    return passed, failed


def plant(build, name, file_name, original, faulty):
    """Copy rtl/ and formal/ into the build folder and plant one bug in the copy."""
    copy = build / "faults" / name
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    shutil.copytree(FORMAL, copy / "formal", ignore=shutil.ignore_patterns("__pycache__"))
    target = copy / "rtl" / file_name
    text = target.read_text()
    if text.count(original) != 1:
        return None
    target.write_text(text.replace(original, faulty))
    return copy


def check_fault(build, fault):
    name, sby_file, file_name, original, faulty, tasks = fault
    copy = plant(build, name, file_name, original, faulty)
    if copy is None:
        return name, False, "bug text not found once in the RTL"
    work = copy / "work"
    work.mkdir()
    results = []
    for task in tasks:
        status, log = run_sby(copy / "formal", sby_file, task, work / task, FAULT_LIMITS[task])
        failures = failed_assertions(log)
        results.append(f"{task} {status}" + (f" ({', '.join(failures)})" if failures else ""))
        if status == "ERROR":
            return name, False, f"{'; '.join(results)}, see {log}"
        # A trace from reset names its step. An induction failure has none and proves nothing.
        if status == "FAIL" and any(" at step " in failure for failure in failures):
            return name, True, "; ".join(results)
    return name, False, "; ".join(results) + ", no trace from reset"


def failed_assertions(log):
    """Return the failed assertions of an sby log as 'name at step N', or 'name' without one."""
    failures = []
    if not log.exists():
        return failures
    text = log.read_text(errors="replace")
    for line in text.splitlines():
        if "summary:" in line and "failed assertion" in line:
            words = line.split("failed assertion", 1)[1].split()
            failure = words[0].split(".", 1)[-1].lstrip("\\")
            if len(words) >= 4 and words[1:3] == ["at", "step"]:
                failure += f" at step {words[3]}"
            if failure not in failures:
                failures.append(failure)

    # btormc numbers the bad states in the order of the model file and prints no names.
    model = log.parent / log.stem / "model" / "design_btor.btor"
    reached = re.findall(r"bad state property (\d+) reachable at bound k = (\d+)", text)
    if reached and model.exists():
        names = [line.split()[3] for line in model.read_text().splitlines()
                 if len(line.split()) >= 4 and line.split()[1] == "bad"]
        for index, step in reached:
            name = names[int(index)] if int(index) < len(names) else f"bad state {index}"
            failures.append(f"{name} at step {step}")
    return failures


def run_faults(args, build):
    faults = [f for f in FAULTS if not args.only or f[0] in args.only]
    passed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(timed, check_fault, build, fault) for fault in faults]
        for future in concurrent.futures.as_completed(futures):
            (name, caught, detail), elapsed = future.result()
            if caught:
                passed += 1
                print(f"PASS fault {name} caught ({elapsed:.0f} s): {detail}")
            else:
                failed += 1
                print(f"FAIL fault {name} not caught ({elapsed:.0f} s): {detail}")
            sys.stdout.flush()
    return passed, failed


def timed(function, *args):
    start = time.time()
    result = function(*args)
    return result, time.time() - start


def main():
    args = parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    if shutil.which(SBY) is None:
        print(f"{SBY} not found")
        print("0 passed, 1 failed")
        return 1
    if args.faults:
        passed, failed = run_faults(args, build)
    else:
        passed, failed = run_proofs(args, build)
    if passed + failed == 0:
        print("nothing selected")
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
