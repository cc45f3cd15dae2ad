#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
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
# folder, never in rtl/, and the proof must not pass on that copy. The bmc task then looks for
# a trace from reset as well.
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
FAULTS = [
    ("release_not_pushed", "tt_token_formal.sby", "tt_token.sv",
     "assign free_push = return_free || release_write;",
     "assign free_push = return_free;"),
    ("marked_row_freed", "tt_token_formal.sby", "tt_token.sv",
     "      return_row          = row;\n",
     ""),
    ("null_token_forgotten", "tt_token_formal.sby", "tt_token.sv",
     "allocated_q <= COUNT_BITS'(1);",
     "allocated_q <= COUNT_BITS'(0);"),
    ("refill_keeps_pointer", "tt_token_formal.sby", "tt_token_free.sv",
     "      end else if (refill) begin\n        read_ptr_q <= read_ptr_q + 1'b1;",
     "      end else if (refill) begin\n        read_ptr_q <= read_ptr_q;"),
    ("head_bypass_late", "tt_cmd_resp_formal.sby", "tt_cmd_resp.sv",
     "if (fifo_write && (count_q == '0)) begin",
     "if (fifo_write && (count_q <= COUNT_BITS'(1))) begin"),
    ("issue_in_initiate", "tt_cmd_resp_formal.sby", "tt_cmd_resp.sv",
     "head_valid_q && !head_is_marker && !slot_initiate_i;",
     "head_valid_q && !head_is_marker;"),
    ("room_margin_short", "tt_cmd_resp_formal.sby", "tt_cmd_resp.sv",
     "localparam int unsigned ROOM_MARGIN = 6;",
     "localparam int unsigned ROOM_MARGIN = 2;"),
]


def parse_args():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs of the block.")
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"), help="build folder")
    parser.add_argument("--faults", action="store_true",
                        help="run the proofs on copies with the deliberate test bugs")
    parser.add_argument("--only", action="append", default=[], help="run only these names")
    parser.add_argument("--tasks", nargs="+", help="sby tasks to run instead of the defaults")
    parser.add_argument("--limit", type=int, help="wall-clock limit in seconds per task")
    parser.add_argument("--jobs", type=int, default=2)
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
    name, sby_file, file_name, original, faulty = fault
    copy = plant(build, name, file_name, original, faulty)
    if copy is None:
        return name, False, "bug text not found once in the RTL"
    work = copy / "work"
    work.mkdir()
    prove, prove_log = run_sby(copy / "formal", sby_file, "prove", work / "prove", 900)
    bmc, bmc_log = run_sby(copy / "formal", sby_file, "bmc", work / "bmc", 900)
    detail = f"prove {prove} {failed_names(prove_log)}, bmc {bmc} {failed_names(bmc_log)}"
    if prove == "ERROR" or bmc == "ERROR":
        return name, False, f"{detail}, see {prove_log} and {bmc_log}"
    return name, prove in ("FAIL", "UNKNOWN"), detail


def failed_names(log):
    names = set()
    if log.exists():
        for line in log.read_text(errors="replace").splitlines():
            if "failed assertion" in line:
                names.add(line.split("failed assertion", 1)[1].split()[0].split(".")[-1])
    return "(" + ", ".join(sorted(names)) + ")" if names else ""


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
