#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import os
import subprocess
import sys
import time
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent.parent
VERILATOR = os.environ.get("VERILATOR", "verilator")

# UNITS AND BUILD CONFIGURATIONS
UNITS = {
    "cluster": {
        "top": "tt_calo_cluster_tb",
        "dir": "dv/calo/unit",
        "sources": ["tt_calo_cluster_tb.sv", "tt_calo_cluster_ref.c"],
    },
}

CONFIGS = {
    "n16": [],
    "n8": ["TT_CALO_N_ETA=8"],
}

BOTH = ["n16", "n8"]

# TESTS: unit, name, sizes, seeds, wall-clock limit in seconds
TESTS = [
    ("cluster", "uniform", BOTH, [1, 2, 3], 300),
    ("cluster", "sparse", BOTH, [1, 2, 3], 300),
    ("cluster", "small", BOTH, [1, 2, 3, 4], 300),
    ("cluster", "full", BOTH, [1], 300),
    ("cluster", "zero", BOTH, [1], 300),
    ("cluster", "edges", BOTH, [1, 2, 3], 300),
    ("cluster", "ties", BOTH, [1, 2, 3, 4], 300),
    ("cluster", "flat_row", BOTH, [1, 2], 300),
    ("cluster", "thresholds", BOTH, [1, 2, 3, 4], 300),
    ("cluster", "saturation", BOTH, [1, 2], 300),
    ("cluster", "swaps", BOTH, [1, 2], 300),
    ("cluster", "mixed", BOTH, [1, 2, 3, 4], 600),
    ("cluster", "reset", BOTH, [1, 2], 300),
]

BUILD_TIMEOUT = 900
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


def parse_args():
    parser = argparse.ArgumentParser(
        description="Build the unit testbench of tt_calo_cluster at both sizes and run its tests.")
    parser.add_argument("--build", default=str(ROOT / "build" / "calo_unit"), help="build folder")
    parser.add_argument("--only", action="append", default=[],
                        help="run only tests whose unit/size/test/seed matches this pattern")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--list", action="store_true", help="print the test list and exit")
    parser.add_argument("--no-build", action="store_true", help="reuse the existing simulators")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and cover-property points and keep each run's data")
    return parser.parse_args()


def test_list(patterns):
    selected = []
    for unit, name, sizes, seeds, limit in TESTS:
        for config in sizes:
            for seed in seeds:
                test_id = f"{unit}/{config}/{name}/{seed}"
                if patterns and not any(fnmatch.fnmatch(test_id, p) for p in patterns):
                    continue
                selected.append((test_id, unit, config, name, seed, limit))
    return selected


def rtl_files():
    names = (ROOT / "rtl" / "tattler_calo.f").read_text().split()
    return [name.replace("${TT_ROOT}", str(ROOT)) for name in names
            if name.endswith(".sv") and not name.endswith("/tattler_calo.sv")]


def initial_state_seed(test_id):
    return zlib.crc32(test_id.encode()) % 1000000 + 1


def build(unit, config, build_dir, coverage=False):
    info = UNITS[unit]
    obj = build_dir / f"{unit}_{config}"
    log = build_dir / f"build_{unit}_{config}.log"
    obj.mkdir(parents=True, exist_ok=True)
    (obj / "sim").unlink(missing_ok=True)
    tb_dir = ROOT / info["dir"]
    cmd = [VERILATOR, "--binary", "--timing", "--assert", "--timescale", "1ns/1ps",
           # Flops start random, seeded per run.
           "--x-assign", "unique", "--x-initial", "unique",
           "-Wno-fatal", "--top-module", info["top"], "-Mdir", str(obj), "-o", "sim",
           "-j", "2", f"-I{ROOT / 'rtl'}", f"-I{tb_dir}"]
    cmd += [f"-D{d}" for d in CONFIGS[config]]
    cmd += rtl_files()
    cmd += [str(tb_dir / name) for name in info["sources"]]
    if coverage:
        cmd += COVERAGE_FLAGS
    try:
        with open(log, "w") as out:
            out.write(" ".join(cmd) + "\n")
            out.flush()
            result = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=BUILD_TIMEOUT)
        ok = result.returncode == 0 and (obj / "sim").exists()
    except (subprocess.TimeoutExpired, OSError):
        ok = False
    return ok, log


def coverage_files(test, build_dir):
    """Simulator of a test, and the files where its coverage data or its failure is kept."""
    stem = build_dir / "coverage" / test[0].replace("/", "_")
    return build_dir / f"{test[1]}_{test[2]}" / "sim", stem.with_suffix(".dat"), \
        stem.with_suffix(".failed")


# A failed run leaves no data, only its reason, so that the coverage check cannot count it.
def run_one(test_id, unit, config, name, seed, limit, build_dir, coverage=False):
    if not coverage:
        return run_test(test_id, unit, config, name, seed, limit, build_dir, [])
    _, data, failed = coverage_files((test_id, unit, config), build_dir)
    data.parent.mkdir(parents=True, exist_ok=True)
    data.unlink(missing_ok=True)
    failed.unlink(missing_ok=True)
    test_id, ok, reason, elapsed = run_test(test_id, unit, config, name, seed, limit, build_dir,
                                            [f"+verilator+coverage+file+{data}"])
    if ok and not data.exists():
        ok, reason = False, "no coverage data written"
    if not ok:
        data.unlink(missing_ok=True)
        failed.write_text(reason + "\n")
    return test_id, ok, reason, elapsed


def run_test(test_id, unit, config, name, seed, limit, build_dir, extra):
    sim = build_dir / f"{unit}_{config}" / "sim"
    log = build_dir / "logs" / (test_id.replace("/", "_") + ".log")
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    if not sim.exists():
        return test_id, False, "no simulator", 0.0
    command = [str(sim), f"+TEST={name}", f"+SEED={seed}", "+verilator+rand+reset+2",
               f"+verilator+seed+{initial_state_seed(test_id)}"] + extra
    try:
        with open(log, "w") as out:
            out.write(" ".join(command) + "\n")
            out.flush()
            result = subprocess.run(command, cwd=build_dir, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=limit)
        code = result.returncode
    except subprocess.TimeoutExpired:
        return test_id, False, f"timeout after {limit} s", time.time() - start
    elapsed = time.time() - start
    text = log.read_text(errors="replace")
    passed_line = f"TEST PASSED {name} seed {seed}" in text
    error_lines = [line for line in text.splitlines()
                   if line.startswith("ERROR") or line.startswith("%Error") or "%Fatal" in line]
    compared = [line for line in text.splitlines() if "crossings compared" in line]
    if code == 0 and passed_line and not error_lines and compared:
        return test_id, True, compared[-1].split(": ", 1)[-1], elapsed
    reason = error_lines[0] if error_lines else f"exit code {code}, no pass line"
    return test_id, False, reason, elapsed


def main():
    args = parse_args()
    build_dir = Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    tests = test_list(args.only)
    if args.list:
        for test in tests:
            print(test[0])
        return 0
    if not tests:
        print("no test matches")
        print("0 passed, 1 failed")
        return 1

    needed = sorted({(t[1], t[2]) for t in tests})
    built = {}
    build_logs = {}
    if args.no_build:
        for unit, config in needed:
            built[(unit, config)] = (build_dir / f"{unit}_{config}" / "sim").exists()
            build_logs[(unit, config)] = "no simulator built"
    else:
        # each build runs two Verilator jobs
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
            futures = {pool.submit(build, unit, config, build_dir, args.coverage): (unit, config)
                       for unit, config in needed}
            for future in concurrent.futures.as_completed(futures):
                ok, log = future.result()
                built[futures[future]] = ok
                build_logs[futures[future]] = f"build failed, see {log}"

    passed = 0
    failed = 0
    runnable = [t for t in tests if built.get((t[1], t[2]))]
    for test in tests:
        if not built.get((test[1], test[2])):
            print(f"FAIL {test[0]}: {build_logs[(test[1], test[2])]}")
            failed += 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, *t, build_dir, args.coverage) for t in runnable]
        for future in concurrent.futures.as_completed(futures):
            test_id, ok, reason, elapsed = future.result()
            if ok:
                passed += 1
                print(f"PASS {test_id} ({elapsed:.1f} s) {reason}")
            else:
                failed += 1
                print(f"FAIL {test_id} ({elapsed:.1f} s): {reason}")
            sys.stdout.flush()

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
