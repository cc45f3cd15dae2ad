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

ROOT = Path(__file__).resolve().parent.parent
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


class Bench:
    """One block's top-level testbench: its sources, build variants, tests and known issues.

    folder is the subfolder of --build that holds the simulators. builds_at_once limits the
    variants built side by side, each with --jobs divided among them; None builds all at once.
    """

    def __init__(self, folder, description, tb_dir, model_c, filelist, top, sources, variants,
                 tests, known_issues, long_tests=(), builds_at_once=None, include_dirs=()):
        self.folder = folder
        self.description = description
        self.tb_dir = tb_dir
        self.model_c = model_c
        self.filelist = filelist
        self.top = top
        self.sources = sources
        self.variants = variants
        self.tests = tests
        self.known_issues = known_issues
        self.long_tests = list(long_tests)
        self.builds_at_once = builds_at_once
        self.include_dirs = [tb_dir] + list(include_dirs)
        self.sim_binary = f"V{top}"

    def parse_args(self):
        parser = argparse.ArgumentParser(description=self.description)
        parser.add_argument("--build", default=str(ROOT / "build"), help="build folder")
        parser.add_argument("--only", action="append", default=[],
                            help="run only tests whose variant/name/seed matches this pattern")
        parser.add_argument("--long", action="store_true", help="include the long tests")
        parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
        parser.add_argument("--list", action="store_true", help="print the test list and exit")
        parser.add_argument("--no-build", action="store_true",
                            help="reuse the existing simulators")
        parser.add_argument("--coverage", action="store_true",
                            help="build with line and cover-property points and keep each "
                                 "run's data")
        return parser.parse_args()

    def test_list(self, include_long, patterns):
        selected = []
        for name, variants, seeds, limit in self.tests + (self.long_tests if include_long else []):
            for variant in variants:
                for seed in seeds:
                    test_id = f"{variant}/{name}/{seed}"
                    if patterns and not any(fnmatch.fnmatch(test_id, p) for p in patterns):
                        continue
                    selected.append((test_id, variant, name, seed, limit))
        return selected

    def read_known_issues(self):
        known = []
        if not self.known_issues.exists():
            return known
        for number, line in enumerate(self.known_issues.read_text().splitlines(), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 1)
            if len(parts) < 2 or not parts[1].strip():
                print(f"known_issues.txt:{number}: entry without a reason is ignored: {line}")
                continue
            known.append((parts[0], parts[1].strip()))
        return known

    # BUILD
    def build_variant(self, variant, build_root, jobs, coverage=False):
        verilator = os.environ.get("VERILATOR", "verilator")
        if shutil.which(verilator) is None:
            return False, f"{verilator} not found"
        if not self.model_c.exists():
            return False, f"{self.model_c.relative_to(ROOT)} missing"
        out_dir = build_root / variant
        out_dir.mkdir(parents=True, exist_ok=True)
        (out_dir / self.sim_binary).unlink(missing_ok=True)
        command = [
            verilator, "--binary", "--timing", "--assert",
            # Flops and RAM arrays start random, seeded per run. Verilator 5.052 gives every word
            # of one array the same value.
            "--x-assign", "unique", "--x-initial", "unique",
            "--timescale", "1ps/1ps",
            "--top-module", self.top,
            "-Mdir", str(out_dir / "obj"),
            "-o", str(out_dir / self.sim_binary),
            # RTL lint belongs to make lint. A lint warning in a unit under work must not hide the
            # functional results, so warnings are printed here and counted but not fatal.
            "-Wno-fatal",
            # -O1 compiles the large test coroutines much faster than the default -Os, and the
            # tests run for seconds either way.
            # TT_SIM_OPT=-O0 trades run time for build time where a build serves one short test.
            "-MAKEFLAGS", "OPT_FAST={0} OPT_SLOW=-O0 OPT_GLOBAL={0}".format(
                os.environ.get("TT_SIM_OPT", "-O1")),
            "-j", str(jobs),
            "-f", str(self.filelist),
        ] + [f"+incdir+{path}" for path in self.include_dirs] + [
            str(path) for path in self.sources] + [
            str(self.model_c),
            "-CFLAGS", f"-I{self.model_c.parent}",
        ]
        for define in self.variants[variant]:
            command.append(f"-D{define}")
        if coverage:
            command += COVERAGE_FLAGS
        env = dict(os.environ, TT_ROOT=str(ROOT))
        log_path = out_dir / "build.log"
        with open(log_path, "w") as log:
            log.write(" ".join(command) + "\n")
            log.flush()
            result = subprocess.run(command, cwd=out_dir, env=env, stdout=log,
                                    stderr=subprocess.STDOUT)
        text = log_path.read_text(errors="replace")
        warnings = len(re.findall(r"^%Warning", text, re.MULTILINE))
        if result.returncode != 0 or not (out_dir / self.sim_binary).exists():
            errors = re.findall(r"^%Error.*$", text, re.MULTILINE)
            reason = errors[0] if errors else f"verilator exited with {result.returncode}"
            return False, f"build error: {reason} (see {log_path})"
        return True, f"{warnings} warnings"

    # RUN
    def coverage_files(self, test, build_root):
        """Simulator of a test, and the files where its coverage data or its failure is kept."""
        _, variant, name, seed, _ = test
        folder = build_root / variant / "coverage"
        return (build_root / variant / self.sim_binary, folder / f"{name}_{seed}.dat",
                folder / f"{name}_{seed}.failed")

    # A failed run leaves no data, only its reason, so that the coverage check cannot count it.
    def run_one(self, test, build_root, coverage=False):
        if not coverage:
            return self.run_test(test, build_root, [])
        _, data, failed = self.coverage_files(test, build_root)
        data.parent.mkdir(parents=True, exist_ok=True)
        data.unlink(missing_ok=True)
        failed.unlink(missing_ok=True)
        test_id, ok, reason, elapsed, log_path = self.run_test(
            test, build_root, [f"+verilator+coverage+file+{data}"])
        if ok and not data.exists():
            ok, reason = False, "no coverage data written"
        if not ok:
            data.unlink(missing_ok=True)
            failed.write_text(reason + "\n")
        return test_id, ok, reason, elapsed, log_path

    def run_test(self, test, build_root, extra):
        test_id, variant, name, seed, limit = test
        out_dir = build_root / variant
        log_dir = out_dir / "logs"
        log_dir.mkdir(parents=True, exist_ok=True)
        log_path = log_dir / f"{name}_{seed}.log"
        state_seed = initial_state_seed(test_id)
        command = [str(out_dir / self.sim_binary), f"+TEST={name}", f"+SEED={seed}",
                   "+verilator+rand+reset+2", f"+verilator+seed+{state_seed}"] + extra
        start = time.monotonic()
        try:
            with open(log_path, "w") as log:
                log.write(" ".join(command) + "\n")
                log.flush()
                process = subprocess.Popen(command, cwd=log_dir, stdout=log,
                                           stderr=subprocess.STDOUT, start_new_session=True)
                try:
                    code = process.wait(timeout=limit)
                except subprocess.TimeoutExpired:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    return (test_id, False, f"timed out after {limit} s",
                            time.monotonic() - start, log_path)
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

    def main(self):
        args = self.parse_args()
        build_root = Path(args.build).resolve() / self.folder
        tests = self.test_list(args.long, args.only)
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
                present = (build_root / variant / self.sim_binary).exists()
                build_ok[variant] = (present, "reused" if present else "no simulator built")
        else:
            workers = len(variants)
            if self.builds_at_once is not None:
                workers = max(1, min(workers, self.builds_at_once(args.jobs)))
            jobs_each = max(1, args.jobs // workers)
            with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
                futures = {v: pool.submit(self.build_variant, v, build_root, jobs_each,
                                          args.coverage)
                           for v in variants}
                for variant in variants:
                    build_ok[variant] = futures[variant].result()
        for variant in variants:
            ok, note = build_ok[variant]
            print(f"BUILD {'ok' if ok else 'FAILED'} {variant}: {note}")

        # run
        known = self.read_known_issues()
        results = []
        runnable = [t for t in tests if build_ok[t[1]][0]]
        for test in tests:
            if not build_ok[test[1]][0]:
                results.append((test[0], False, f"not built: {build_ok[test[1]][1]}", 0.0, None))
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = [pool.submit(self.run_one, test, build_root, args.coverage)
                       for test in runnable]
            for future in concurrent.futures.as_completed(futures):
                results.append(future.result())
        order = {test[0]: index for index, test in enumerate(tests)}
        results.sort(key=lambda r: order[r[0]])

        passed = 0
        failed = 0
        known_failures = 0
        for test_id, ok, reason, elapsed, log_path in results:
            where = f" [{log_path}]" if log_path and not ok else ""
            verdict = print_verdict(test_id, ok, reason, elapsed, known_reason(known, test_id),
                                    where)
            passed += verdict == "pass"
            known_failures += verdict == "known"
            failed += verdict == "fail"
        if known_failures:
            print(f"{known_failures} known issues failed as listed")
        print(f"{passed} passed, {failed} failed")
        return 1 if failed else 0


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


def initial_state_seed(test_id):
    """Seed of the random initial state, fixed per test so that a failure repeats."""
    return zlib.crc32(test_id.encode()) % 1000000 + 1


# TATTLER-TCU
TB_DIR = ROOT / "dv" / "tb"
MODEL_DIR = ROOT / "dv" / "model"

# BUILD VARIANTS
VARIANTS = {
    "default": [],
    "small": ["TT_N_CHANNELS=4", "TT_N_CLASSES=16", "TT_N_TOKENS=256", "TT_ALIGN_DEPTH=4"],
    "narrow": ["TT_N_CHANNELS=4", "TT_N_CLASSES=64", "TT_N_TOKENS=4096", "TT_ALIGN_DEPTH=32"],
    "wide": ["TT_N_CHANNELS=16", "TT_N_CLASSES=16", "TT_N_TOKENS=256", "TT_ALIGN_DEPTH=4"],
    "mid": ["TT_N_CHANNELS=7", "TT_N_CLASSES=24", "TT_N_TOKENS=1024", "TT_ALIGN_DEPTH=13"],
}

# TESTS: name, variants, seeds, wall-clock limit in seconds
TESTS = [
    ("smoke", ["default", "small", "narrow", "wide", "mid"], [1], 300),
    ("random", ["default"], [1, 2, 3, 4], 300),
    ("random", ["small"], [1, 2, 3], 300),
    ("random", ["narrow", "wide", "mid"], [1], 300),
    ("crc", ["default", "small", "narrow", "wide"], [1], 300),
    ("links", ["default", "small", "narrow", "wide"], [1], 300),
    ("reset", ["default", "small", "narrow", "wide"], [1], 300),
    ("tokens", ["default", "small", "narrow", "wide"], [1], 400),
    ("token_random", ["default", "small", "narrow", "wide"], [1], 400),
    ("resp_bound", ["default", "small", "narrow", "wide"], [1], 300),
    ("deadtime", ["default", "small", "narrow", "wide"], [1], 500),
    ("history", ["default", "small", "narrow", "wide"], [1], 400),
    ("lumi", ["default", "small", "narrow", "wide"], [1], 400),
    ("corner", ["default", "small", "narrow", "wide"], [1], 300),
    ("veto", ["default", "small", "narrow", "wide"], [1], 500),
    ("rates", ["default", "small"], [1], 600),
    ("irq", ["default", "small", "narrow", "wide"], [1], 400),
    ("busy", ["default", "small", "narrow", "wide"], [1], 400),
    ("minbias", ["default", "small", "narrow", "wide"], [1], 300),
    ("shadow", ["default", "small", "narrow", "wide"], [1], 400),
    ("swaps", ["default", "small", "narrow", "wide"], [1], 400),
    ("meet", ["default", "small", "narrow", "wide"], [1], 300),
    ("limits", ["default", "small", "narrow", "wide"], [1], 400),
    ("nofire_readback", ["default", "small", "narrow", "wide"], [1], 300),
    ("age_wrap", ["default", "small", "narrow", "wide"], [1], 400),
    ("busy_reset", ["default", "small"], [1, 2, 3], 400),
    ("live_reads", ["default", "small"], [1, 2, 127], 400),
    ("busy_reset", ["narrow", "wide"], [1], 400),
    ("live_reads", ["narrow", "wide"], [1], 400),
    ("align_window", ["default", "small", "narrow", "wide"], [1], 300),
    ("class_priority", ["default", "small", "narrow", "wide"], [1], 300),
    ("prescale_limits", ["default", "small", "narrow", "wide"], [1], 300),
    ("lumi_scrub_read", ["default", "small", "narrow", "wide"], [1], 400),
    ("regmap", ["default", "small", "narrow", "wide"], [1], 400),
    ("return_arbiter", ["default", "small", "narrow", "wide"], [1], 300),
    ("realign", ["default", "small"], [1, 2, 3], 300),
    ("realign", ["narrow", "wide"], [1], 300),
    ("far_request", ["default", "small", "narrow", "wide"], [1], 300),
    ("xnum_start", ["default", "small", "narrow", "wide"], [1], 300),
    ("status_edges", ["default", "small", "narrow", "wide"], [1], 400),
    ("lumi_wide", ["default", "small"], [1], 900),
    ("blank_rows", ["default", "small", "narrow", "wide"], [1], 300),
    ("lumi_swap_scrub", ["default", "small", "narrow", "wide"], [1], 600),
    ("startup_access", ["default", "small", "narrow", "wide"], [1], 300),
    ("xnum_wrap", ["default", "small"], [1], 300),
    ("staging_latch", ["default", "small"], [1], 900),
    ("rule_edges", ["default", "small"], [1], 300),
    ("wait_worst", ["default", "small"], [1], 400),
    ("rate_windows", ["default", "small"], [1], 300),
    ("interaction_classes", ["narrow", "wide"], [1], 300),
    ("counter_carry", ["default", "small"], [1], 300),
    ("early_requests", ["default", "small"], [1, 2, 3, 4, 5], 300),
]

LONG_TESTS = [
    ("long", ["default"], [1], 3600),
]

TCU = Bench(
    folder="tb",
    description="Build the testbench variants and run the tests.",
    tb_dir=TB_DIR,
    model_c=MODEL_DIR / "tt_model.c",
    filelist=ROOT / "rtl" / "tattler_tcu.f",
    top="tt_tb",
    sources=[TB_DIR / "tt_tb.vlt", TB_DIR / "tt_tb_pkg.sv", TB_DIR / "tt_tb.sv",
             # simulation versions of the formal properties, bound into their units
             ROOT / "formal" / "tt_token_sva.sv", ROOT / "formal" / "tt_cmd_resp_sva.sv",
             TB_DIR / "tt_tb_errors.cpp"],
    variants=VARIANTS,
    tests=TESTS,
    known_issues=ROOT / "dv" / "tests" / "known_issues.txt",
    long_tests=LONG_TESTS,
)

test_list = TCU.test_list
coverage_files = TCU.coverage_files
read_known_issues = TCU.read_known_issues

if __name__ == "__main__":
    sys.exit(TCU.main())
