#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TB_DIR = ROOT / "dv" / "calo" / "tb"
MODEL_DIR = ROOT / "dv" / "calo" / "model"
KNOWN_ISSUES = ROOT / "dv" / "calo" / "tests" / "known_issues.txt"

# BUILD VARIANTS: N_ETA, ALIGN_DEPTH, RING_DEPTH, HOT_WINDOW_LOG2
SIZES = {
    "default": (16, 16, 256, 16),
    "small": (8, 4, 64, 8),
    "align32": (16, 32, 256, 10),
    "hot": (16, 16, 256, 8),
    "mid": (12, 13, 128, 10),
}
VARIANTS = {
    name: [f"TT_CALO_N_ETA={n}", f"TT_CALO_ALIGN_DEPTH={a}", f"TT_CALO_RING_DEPTH={r}",
           f"TT_CALO_HOT_WINDOW_LOG2={h}"]
    for name, (n, a, r, h) in SIZES.items()
}

# TESTS: name, variants, seeds, wall-clock limit in seconds
TESTS = [
    ("smoke", ["default", "small", "align32", "mid"], [1], 300),
    ("random_energy", ["default"], [1, 2, 3], 300),
    ("random_energy", ["small", "align32"], [1], 300),
    ("random_energy", ["mid"], [1, 2], 300),
    ("edges", ["default", "small"], [1], 300),
    ("link_faults", ["default", "small", "align32"], [1, 2], 300),
    ("phases", ["default", "small", "align32", "mid"], [1, 2], 300),
    ("slip_drop", ["default", "small"], [1, 2], 300),
    ("reset_traffic", ["default", "small"], [1, 2], 300),
    ("reset_phases", ["default", "small"], [1], 300),
    ("masks_hot", ["hot"], [1, 2], 400),
    ("tables", ["default", "small"], [1], 600),
    ("delay", ["default", "small"], [1, 2], 300),
    ("live_swap", ["default", "small"], [1, 2], 300),
    ("readout_age", ["default", "small"], [1], 400),
    ("readout_rate", ["default", "small", "mid"], [1, 2], 400),
    ("readout_ptr", ["default", "small"], [1], 400),
    ("readout_reset", ["default", "small"], [1, 2], 400),
    ("regs_edges", ["default", "small"], [1], 300),
    ("align_change", ["default", "small"], [1, 2], 300),
    ("hot_edges", ["hot"], [1, 2], 400),
    ("table_edges", ["default", "small"], [1, 2], 400),
    ("words_edges", ["default", "small"], [1, 2], 300),
    ("regmap", ["default", "small"], [1], 300),
]

SIM_BINARY = "Vtt_calo_tb"
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


def parse_args():
    parser = argparse.ArgumentParser(
        description="Build the calorimeter testbench variants and run the tests.")
    parser.add_argument("--build", default=str(ROOT / "build"), help="build folder")
    parser.add_argument("--only", action="append", default=[],
                        help="run only tests whose variant/name/seed matches this pattern")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--list", action="store_true", help="print the test list and exit")
    parser.add_argument("--no-build", action="store_true", help="reuse the existing simulators")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and cover-property points and keep each run's data")
    return parser.parse_args()


def test_list(patterns):
    selected = []
    for name, variants, seeds, limit in TESTS:
        for variant in variants:
            for seed in seeds:
                test_id = f"{variant}/{name}/{seed}"
                if patterns and not any(fnmatch.fnmatch(test_id, p) for p in patterns):
                    continue
                selected.append((test_id, variant, name, seed, limit))
    return selected


def read_known_issues():
    known = []
    if not KNOWN_ISSUES.exists():
        return known
    for number, line in enumerate(KNOWN_ISSUES.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2 or not parts[1].strip():
            print(f"known_issues.txt:{number}: entry without a reason is ignored: {line}")
            continue
        known.append((parts[0], parts[1].strip()))
    return known


def known_reason(known, test_id):
    for pattern, reason in known:
        if fnmatch.fnmatch(test_id, pattern):
            return reason
    return None


def print_verdict(test_id, ok, reason, elapsed, listed, where=""):
    """Print one test's verdict, with its known-issue entry if listed, and return its kind."""
    if ok:
        print(f"PASS  {test_id} ({elapsed:.1f} s)")
        if listed:
            print(f"      {test_id} is listed as a known issue but passed: {listed}")
        return "pass"
    if listed:
        print(f"KNOWN {test_id} ({elapsed:.1f} s): {reason}{where}")
        print(f"      known issue: {listed}")
        return "known"
    print(f"FAIL  {test_id} ({elapsed:.1f} s): {reason}{where}")
    return "fail"


# BUILD

def build_variant(variant, build_root, jobs, coverage=False):
    verilator = os.environ.get("VERILATOR", "verilator")
    if shutil.which(verilator) is None:
        return False, f"{verilator} not found"
    model_c = MODEL_DIR / "tt_calo_model.c"
    if not model_c.exists():
        return False, f"{model_c.relative_to(ROOT)} missing"
    out_dir = build_root / variant
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / SIM_BINARY).unlink(missing_ok=True)
    command = [
        verilator, "--binary", "--timing", "--assert",
        # Flops and RAM arrays start random, seeded per run. Verilator 5.052 gives every word of
        # one array the same value.
        "--x-assign", "unique", "--x-initial", "unique",
        "--timescale", "1ps/1ps",
        "--top-module", "tt_calo_tb",
        "-Mdir", str(out_dir / "obj"),
        "-o", str(out_dir / SIM_BINARY),
        # RTL lint belongs to make lint, so warnings are printed here and counted but not fatal.
        "-Wno-fatal",
        "-MAKEFLAGS", "OPT_FAST={0} OPT_SLOW=-O0 OPT_GLOBAL={0}".format(
            os.environ.get("TT_SIM_OPT", "-O1")),
        "-j", str(jobs),
        "-f", str(ROOT / "rtl" / "tattler_calo.f"),
        f"+incdir+{TB_DIR}",
        str(TB_DIR / "tt_calo_tb.vlt"),
        str(TB_DIR / "tt_calo_tb_pkg.sv"),
        str(TB_DIR / "tt_calo_tb.sv"),
        str(TB_DIR / "tt_calo_tb_errors.cpp"),
        str(model_c),
        "-CFLAGS", f"-I{MODEL_DIR}",
    ]
    for define in VARIANTS[variant]:
        command.append(f"-D{define}")
    if coverage:
        command += COVERAGE_FLAGS
    env = dict(os.environ, TT_ROOT=str(ROOT))
    log_path = out_dir / "build.log"
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, cwd=out_dir, env=env, stdout=log, stderr=subprocess.STDOUT)
    text = log_path.read_text(errors="replace")
    warnings = len(re.findall(r"^%Warning", text, re.MULTILINE))
    if result.returncode != 0 or not (out_dir / SIM_BINARY).exists():
        errors = re.findall(r"^%Error.*$", text, re.MULTILINE)
        reason = errors[0] if errors else f"verilator exited with {result.returncode}"
        return False, f"build error: {reason} (see {log_path})"
    return True, f"{warnings} warnings"


# RUN
def initial_state_seed(test_id):
    """Seed of the random initial state, fixed per test so that a failure repeats."""
    return zlib.crc32(test_id.encode()) % 1000000 + 1


def coverage_files(test, build_root):
    """Simulator of a test, and the files where its coverage data or its failure is kept."""
    _, variant, name, seed, _ = test
    folder = build_root / variant / "coverage"
    return (build_root / variant / SIM_BINARY, folder / f"{name}_{seed}.dat",
            folder / f"{name}_{seed}.failed")


# A failed run leaves no data, only its reason, so that the coverage check cannot count it.
def run_one(test, build_root, coverage=False):
    if not coverage:
        return run_test(test, build_root, [])
    _, data, failed = coverage_files(test, build_root)
    data.parent.mkdir(parents=True, exist_ok=True)
    data.unlink(missing_ok=True)
    failed.unlink(missing_ok=True)
    test_id, ok, reason, elapsed, log_path = run_test(
        test, build_root, [f"+verilator+coverage+file+{data}"])
    if ok and not data.exists():
        ok, reason = False, "no coverage data written"
    if not ok:
        data.unlink(missing_ok=True)
        failed.write_text(reason + "\n")
    return test_id, ok, reason, elapsed, log_path


def run_test(test, build_root, extra):
    test_id, variant, name, seed, limit = test
    out_dir = build_root / variant
    log_dir = out_dir / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    log_path = log_dir / f"{name}_{seed}.log"
    state_seed = initial_state_seed(test_id)
    command = [str(out_dir / SIM_BINARY), f"+TEST={name}", f"+SEED={seed}",
               "+verilator+rand+reset+2", f"+verilator+seed+{state_seed}"] + extra
    start = time.monotonic()
    try:
        with open(log_path, "w") as log:
            log.write(" ".join(command) + "\n")
            log.flush()
            process = subprocess.Popen(command, cwd=log_dir, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            try:
                code = process.wait(timeout=limit)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return test_id, False, f"timed out after {limit} s", time.monotonic() - start, log_path
    except OSError as error:
        return test_id, False, f"could not run: {error}", time.monotonic() - start, log_path
    elapsed = time.monotonic() - start
    text = log_path.read_text(errors="replace")
    final = re.findall(r"^(?:PASS|FAIL) .*$", text, re.MULTILINE)
    if final and final[-1].startswith("PASS") and code == 0:
        return test_id, True, "", elapsed, log_path
    if final and final[-1].startswith("FAIL"):
        reason = final[-1][5:]
        if "%Error" in reason:
            errors = re.findall(r"^.*%Error: .*$", text, re.MULTILINE)
            if errors:
                reason += ": " + errors[0].strip()
        return test_id, False, reason, elapsed, log_path
    errors = re.findall(r"^.*%Error.*$", text, re.MULTILINE)
    if errors:
        return test_id, False, errors[0].strip(), elapsed, log_path
    if code < 0:
        return test_id, False, f"crashed with signal {-code}", elapsed, log_path
    if not final:
        return test_id, False, f"no verdict, exit code {code}", elapsed, log_path
    return test_id, False, f"exit code {code}", elapsed, log_path


def main():
    args = parse_args()
    build_root = Path(args.build).resolve() / "calo_tb"
    tests = test_list(args.only)
    if args.list:
        for test in tests:
            print(test[0])
        return 0
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    # build every variant that a selected test needs
    variants = sorted({test[1] for test in tests})
    build_ok = {}
    if args.no_build:
        for variant in variants:
            present = (build_root / variant / SIM_BINARY).exists()
            build_ok[variant] = (present, "reused" if present else "no simulator built")
    else:
        # Each build takes two make jobs, so --jobs 2 builds one variant at a time.
        workers = max(1, min(len(variants), args.jobs // 2))
        jobs_each = max(1, args.jobs // workers)
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            futures = {v: pool.submit(build_variant, v, build_root, jobs_each, args.coverage)
                       for v in variants}
            for variant in variants:
                build_ok[variant] = futures[variant].result()
    for variant in variants:
        ok, note = build_ok[variant]
        print(f"BUILD {'ok' if ok else 'FAILED'} {variant}: {note}")

    # run
    known = read_known_issues()
    results = []
    runnable = [t for t in tests if build_ok[t[1]][0]]
    for test in tests:
        if not build_ok[test[1]][0]:
            results.append((test[0], False, f"not built: {build_ok[test[1]][1]}", 0.0, None))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, test, build_root, args.coverage) for test in runnable]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())
    order = {test[0]: index for index, test in enumerate(tests)}
    results.sort(key=lambda r: order[r[0]])

    passed = 0
    failed = 0
    known_failures = 0
    for test_id, ok, reason, elapsed, log_path in results:
        where = f" [{log_path}]" if log_path and not ok else ""
        verdict = print_verdict(test_id, ok, reason, elapsed, known_reason(known, test_id), where)
        passed += verdict == "pass"
        known_failures += verdict == "known"
        failed += verdict == "fail"
    if known_failures:
        print(f"{known_failures} known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
