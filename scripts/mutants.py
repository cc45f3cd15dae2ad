#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table, or run the table's mutants against their tests.

draw: picks lines with shuf, half of them control lines, and applies the first operator of the
      fixed list that fits each line. Rows are only ever appended.
run:  applies each mutant to a copy of the repository and runs its catching test there.
"""

import argparse
import hashlib
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
UNIT_PREFIX = {"tt_link_rx": "tt_link_", "tt_class": "tt_class", "tt_prescale": "tt_prescale",
               "tt_token": "tt_token", "tt_cmd": "tt_cmd", "tt_history": "tt_history",
               "tt_lumi": "tt_lumi", "tt_regs": "tt_regs",
               "tt_calo_link_rx": "tt_calo_link", "tt_calo_lut": "tt_calo_lut",
               "tt_calo_cluster": "tt_calo_cluster", "tt_calo_jet": "tt_calo_jet",
               "tt_calo_out": "tt_calo_out", "tt_calo_ring": "tt_calo_ring",
               "tt_calo_regs": "tt_calo_regs"}
BLOCK_UNITS = {"tcu": [u for u in UNIT_PREFIX if not u.startswith("tt_calo_")],
               "calo": [u for u in UNIT_PREFIX if u.startswith("tt_calo_")]}

# FIXED OPERATOR LIST, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r"(?<![<>=])>=", ">"),
    ("lt-to-le", r"(?<![<>=])<(?![<=])", "<="),
    ("plus-one-to-minus-one", r"\+ *1'b1|\+ *1\b", "- 1"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
    ("plus-to-minus", r"(?<= )\+(?= )", "-"),
    ("minus-to-plus", r"(?<= )-(?= )", "+"),
    ("xor-to-or", r"(?<= )\^(?= )", "|"),
    ("bit-and-to-or", r"(?<= )&(?= )", "|"),
    ("bit-or-to-and", r"(?<= )\|(?= )", "&"),
]

CONTROL = re.compile(r"\b(if|case|else)\b|valid|ready|state|&&|\|\||==|!=|\bbusy\b|pending")
SKIP = re.compile(r"^\s*(//|`|input|output|logic|localparam|parameter|typedef|module|endmodule|"
                  r"import|end|begin|\)|\(|always|initial|default|for\s*\()")
TIME_OUT = re.compile(r": (timed out|timeout) after \d+ s")
# Reset branches and constant defaults make weak mutants, so they are not drawn.
CONSTANT = re.compile(r"^[\w\.\[\]]+\s*<?=\s*(\d*'[bhd]?[0-9a-fA-F]+|'0|'1|'\{.*\}|\d+);$|rst_ni")


def unit_of(path):
    name = os.path.basename(path)
    for unit, prefix in UNIT_PREFIX.items():
        if name.startswith(prefix):
            return unit
    return None


def candidates(units):
    rows = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not name.endswith(".sv") or unit_of(name) not in units:
            continue
        path = os.path.join("rtl", name)
        in_assert = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                stripped = text.strip()
                if "ASSERTIONS" in stripped:
                    in_assert = True
                if in_assert or not stripped or SKIP.match(stripped) or "TT_" in stripped:
                    continue
                code = stripped.split("//")[0].strip()
                if CONSTANT.search(code):
                    continue
                for kind, pattern, replacement in OPERATORS:
                    if re.search(pattern, code):
                        new = text.replace(code, re.sub(pattern, replacement, code, count=1), 1)
                        cls = "control" if CONTROL.search(code) else "data"
                        rows.append((path, number, cls, kind, text.rstrip("\n"), new.rstrip("\n")))
                        break
    return rows


def shuf(lines, count, seed):
    source = b"".join(hashlib.sha256(f"{seed}-{i}".encode()).digest() for i in range(4096))
    path = os.path.join(ROOT, "build", "mutants", "random")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as handle:
        handle.write(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={path}"],
                         input="\n".join(lines) + "\n", stdout=subprocess.PIPE, text=True,
                         check=True).stdout
    return [line for line in out.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def draw(args):
    rows = read_table()
    # Rows follow their text as lines move, and removed rows keep their ids in the resolutions.
    taken = {(row["file"], row["line"]) for row in rows}
    taken |= {(row["file"], row["old"]) for row in rows}
    pool = [c for c in candidates(BLOCK_UNITS[args.block])
            if (c[0], str(c[1])) not in taken and (c[0], c[4].strip()) not in taken]
    keyed = {f"{c[0]}:{c[1]}": c for c in pool}
    half = args.count // 2
    picks = []
    for cls, count in (("control", half), ("data", args.count - half)):
        keys = [k for k, c in keyed.items() if c[2] == cls]
        picks += shuf(keys, count, f"{args.seed}-{cls}")
    used = [row["id"] for row in rows] + list(read_resolutions())
    next_id = max([int(name[1:]) for name in used] + [0]) + 1
    for key in picks:
        path, number, cls, kind, old, new = keyed[key]
        rows.append({"id": f"M{next_id:02d}", "unit": unit_of(path), "file": path,
                     "line": str(number), "kind": f"{cls}:{kind}", "old": old.strip(),
                     "new": new.strip(), "test": args.test})
        next_id += 1
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(picks)} mutants drawn, table has {len(rows)} rows")


def apply_mutant(lines, row):
    """Replace the row's old line with its new text in place; False when the line is gone."""
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # Edits above the line move it; the mutant follows its text while that text is unique.
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    return True


def test_patterns(row):
    """Test patterns of a row by runner: Tattler-TCU top level, its unit tests, and Tattler-CALO.

    Unit patterns start with the unit's name, and Tattler-CALO patterns with "calo:".
    """
    patterns = [p.strip() for p in row["test"].split("+") if p.strip()]
    calo = [p[len("calo:"):] for p in patterns if p.startswith("calo:")]
    patterns = [p for p in patterns if not p.startswith("calo:")]
    unit = [p for p in patterns if p.split("/")[0] in ("token", "link")]
    return [p for p in patterns if p not in unit], unit, calo


def run_order(rows):
    """Rows with the most simulators to build or tests to run first, so the last to end is short."""
    def cost(row):
        top, unit, calo = test_patterns(row)
        return len(top) + 2 * len(unit) + 2 * len(calo) + sum(p.count("*") for p in top + unit)
    return sorted(rows, key=cost, reverse=True)


def cache_env(build):
    """Compiler cache for the mutant builds, when ccache is installed.

    Every mutant copy compiles the same Verilator runtime, reference model and testbench C++,
    which the cache then compiles once. The base folder makes the copies' paths alike.
    """
    if shutil.which("ccache") is None:
        return {}
    return {"OBJCACHE": "ccache", "CCACHE_DIR": os.path.join(build, "ccache"),
            "CCACHE_BASEDIR": build, "CCACHE_SLOPPINESS": "pch_defines,time_macros",
            "CCACHE_MAXSIZE": "2G"}


def build_log_tail(work, lines=15):
    """Last lines of every simulator build log in a mutant copy, for a build that failed."""
    tails = []
    for base, _, files in os.walk(os.path.join(work, "build")):
        if "build.log" in files:
            with open(os.path.join(base, "build.log"), errors="replace") as handle:
                text = handle.read().splitlines()[-lines:]
            tails.append(f"{os.path.relpath(base, work)}/build.log:\n" + "\n".join(text))
    return "\n".join(tails)


def run_one(row, build):
    """Verdict of one mutant. Its copy is removed afterwards and its log kept beside it."""
    work = os.path.join(build, row["id"])
    try:
        row, verdict, log = test_one(row, work, build)
        with open(work + ".log", "w") as handle:
            handle.write(log)
        tail = log[-400:]
        if verdict == "no-build":
            tail = (tail + "\n" + build_log_tail(work))[-2000:]
        return row, verdict, tail
    finally:
        # The copies take 0.3 to 0.5 GB each, 10 GB for the whole table if they were kept.
        shutil.rmtree(work, ignore_errors=True)


def test_one(row, work, build):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for part in ("rtl", "dv", "sw", "formal", "Makefile", "scripts"):
        src = os.path.join(ROOT, part)
        dst = os.path.join(work, part)
        if os.path.isdir(src):
            shutil.copytree(src, dst)
        else:
            shutil.copy(src, dst)
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    if not apply_mutant(lines, row):
        return row, "gone", "line no longer matches the table"
    with open(target, "w") as handle:
        handle.writelines(lines)
    top, unit, calo = test_patterns(row)
    commands = []
    if top:
        commands.append([sys.executable, os.path.join(work, "dv", "run_tests.py"), "--build",
                         os.path.join(work, "build"), "--jobs", "2"] +
                        [arg for p in top for arg in ("--only", p)])
    if unit:
        commands.append([sys.executable, os.path.join(work, "dv", "unit", "run_unit.py"),
                         "--build", os.path.join(work, "build", "unit"), "--jobs", "2"] +
                        [arg for p in unit for arg in ("--only", p)])
    if calo:
        commands.append([sys.executable, os.path.join(work, "dv", "calo", "run_tests.py"),
                         "--build", os.path.join(work, "build", "calo"), "--jobs", "2"] +
                        [arg for p in calo for arg in ("--only", p)])
    log = ""
    counts = []
    for command in commands:
        proc = subprocess.run(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, env=dict(os.environ, TT_ROOT=work, TT_SIM_OPT="-O0",
                                                  **cache_env(build)))
        log += proc.stdout
        closing = re.findall(r"^(\d+) passed, (\d+) failed", proc.stdout, re.M)
        tests = re.findall(r"^(?:PASS|FAIL|KNOWN) ", proc.stdout, re.M)
        counts.append((proc.returncode, closing[-1] if closing and tests else None))
    if "BUILD FAILED" in log or "build failed" in log.lower():
        return row, "no-build", log
    # A runner that ran no test, or stopped without a count, leaves the mutant undecided.
    undecided = [closing is None or (code != 0 and closing[1] == "0") for code, closing in counts]
    if not counts or any(undecided):
        return row, "not-run", log
    # A test stopped by its wall-clock limit has not caught the mutant.
    failures = [line for line in log.splitlines() if line.startswith("FAIL")]
    if any(not TIME_OUT.search(line) for line in failures):
        return row, "killed", log
    return row, "timed-out" if failures else "survived", log


EQY_TEMPLATE = """[gold]
read_slang -D SYNTHESIS {defines} -I {rtl} {files_gold} --top {top}
prep -top {top}
memory_map
flatten

[gate]
read_slang -D SYNTHESIS {defines} -I {rtl} {files_gate} --top {top}
prep -top {top}
memory_map
flatten

[strategy sat]
use sat
depth 5
"""


def prove(args):
    row = {r["id"]: r for r in read_table()}[args.id]
    work = os.path.join(args.build, "mutants-eqy", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    gold = os.path.join(ROOT, row["file"])
    gate = os.path.join(work, os.path.basename(row["file"]))
    with open(gold) as handle:
        lines = handle.readlines()
    if not apply_mutant(lines, row):
        print(f"{row['id']}: line not found once")
        return 1
    with open(gate, "w") as handle:
        handle.writelines(lines)
    package = "tt_calo_pkg.sv" if row["unit"].startswith("tt_calo_") else "tt_pkg.sv"
    base = [os.path.join(ROOT, "rtl", name) for name in
            (package, "tt_ram_sp.sv", "tt_phase_copy.sv", "tt_init_count.sv", "tt_link_crc.sv")]
    prefix = UNIT_PREFIX[row["unit"]]
    unit_files = sorted(os.path.join(ROOT, "rtl", n) for n in os.listdir(os.path.join(ROOT, "rtl"))
                        if n.startswith(prefix) and n.endswith(".sv"))
    gate_files = [gate if f == gold else f for f in unit_files]
    config = EQY_TEMPLATE.format(rtl=os.path.join(ROOT, "rtl"), top=args.top or row["unit"],
                                 defines=" ".join(f"-D {d}" for d in args.define),
                                 files_gold=" ".join(base + unit_files),
                                 files_gate=" ".join(base + gate_files))
    path = os.path.join(work, "mutant.eqy")
    with open(path, "w") as handle:
        handle.write(config)
    proc = subprocess.run(["eqy", "-f", path, "-d", os.path.join(work, "run")], cwd=work,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    proved = proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout
    print(f"{row['id']}: {'proved equivalent' if proved else 'NOT proved equivalent'}")
    print(f"{1 if proved else 0} passed, {0 if proved else 1} failed")
    return 0 if proved else 1


def read_resolutions():
    path = os.path.join(ROOT, "dv", "mutants", "resolutions.tsv")
    if not os.path.exists(path):
        return {}
    with open(path) as handle:
        return {r["id"]: r for r in csv.DictReader(handle, delimiter="\t")}


def run(args):
    rows = [r for r in read_table() if not args.units or r["unit"] in args.units.split(",")]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    if not rows:
        print("no mutant selected")
        print("0 passed, 1 failed")
        return 1
    resolutions = read_resolutions()
    waived = {k for k, r in resolutions.items() if r["resolution"] in ("waived", "equivalent")}
    # A survivor listed as a known issue still needs its test; it is reported, not counted.
    known = {k for k, r in resolutions.items() if r["resolution"] == "known"}
    known_seen = 0
    if sum(r["resolution"] == "waived" for r in resolutions.values()) > 2:
        print("more than two mutants waived")
        print("0 passed, 1 failed")
        return 1
    build = os.path.abspath(os.path.join(args.build, "mutants"))
    os.makedirs(build, exist_ok=True)
    passed = failed = 0
    # A mutant proved equivalent is not run again; its proof is `scripts/mutants.py prove ID`.
    def job(row):
        if resolutions.get(row["id"], {}).get("resolution") == "equivalent":
            return row, "equivalent", ""
        return run_one(row, build)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = {row["id"]: (verdict, tail) for row, verdict, tail in
                    pool.map(job, run_order(rows))}
        for row in rows:
            verdict, tail = verdicts[row["id"]]
            ok = verdict in ("killed", "equivalent") or (verdict == "survived" and row["id"] in waived)
            if verdict == "survived" and row["id"] in known:
                known_seen += 1
                print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} survived "
                      f"(known issue: {resolutions[row['id']]['evidence']})")
                continue
            note = resolutions.get(row["id"], {}).get("resolution", "")
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}"
                  f"{f' ({note})' if ok and verdict == 'survived' else ''}")
            if not ok:
                print("\n".join("    | " + line for line in tail.splitlines()))
            passed += ok
            failed += not ok
    if known_seen:
        print(f"{known_seen} known issues, not counted as failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", default="tattler-tcu")
    d.add_argument("--test", default="default/random/1")
    d.add_argument("--block", choices=sorted(BLOCK_UNITS), default="tcu")
    p = sub.add_parser("prove")
    p.add_argument("id")
    p.add_argument("--top", default="")
    p.add_argument("--define", action="append", default=[],
                   help="build macro, for example a smaller size that keeps the proof short")
    p.add_argument("--build", default=os.path.join(ROOT, "build"))
    r = sub.add_parser("run")
    r.add_argument("--build", default=os.path.join(ROOT, "build"))
    r.add_argument("--units", default="")
    r.add_argument("--ids", default="")
    r.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
