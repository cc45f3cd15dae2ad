#!/usr/bin/env python3
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TB_DIR = ROOT / "dv" / "calo" / "tb"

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
    ("early_requests", ["default", "small"], [1, 2, 3], 300),
    ("align_change", ["default", "small"], [1, 2], 300),
    ("hot_edges", ["hot"], [1, 2], 400),
    ("table_edges", ["default", "small"], [1, 2], 400),
    ("words_edges", ["default", "small"], [1, 2], 300),
    ("regmap", ["default", "small"], [1], 300),
]

# Each build takes two make jobs, so --jobs 2 builds one variant at a time.
CALO = run_tests.Bench(
    folder="calo_tb",
    description="Build the calorimeter testbench variants and run the tests.",
    tb_dir=TB_DIR,
    model_c=ROOT / "dv" / "calo" / "model" / "tt_calo_model.c",
    filelist=ROOT / "rtl" / "tattler_calo.f",
    top="tt_calo_tb",
    sources=[TB_DIR / "tt_calo_tb.vlt", TB_DIR / "tt_calo_tb_pkg.sv", TB_DIR / "tt_calo_tb.sv",
             ROOT / "dv" / "tb" / "tt_tb_errors.cpp"],
    variants=VARIANTS,
    tests=TESTS,
    known_issues=ROOT / "dv" / "calo" / "tests" / "known_issues.txt",
    builds_at_once=lambda jobs: jobs // 2,
    # the random numbers and error counts shared with Tattler-TCU's testbench
    include_dirs=[ROOT / "dv" / "tb"],
)

test_list = CALO.test_list
coverage_files = CALO.coverage_files
read_known_issues = CALO.read_known_issues
known_reason = run_tests.known_reason

if __name__ == "__main__":
    sys.exit(CALO.main())
