#!/usr/bin/env python3
"""Draw and run one-line RTL faults (mutants) against the unit tests.

The faults in mutants.tsv are deliberate test bugs. Each is applied to a copy
of the tree under the build folder, never to the product.
"""
import argparse
import concurrent.futures
import os
import random
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# Unit name: (RTL files, test name in the Makefile)
UNITS = {
    "fifo": (["rtl/dsd_fifo.sv"], "fifo"),
    "rob": (["rtl/dsd_rob.sv"], "rob"),
    "packer": (["rtl/dsd_packer.sv"], "packer"),
    "job_proc": (["rtl/dsd_job_proc.sv", "rtl/dsd_job_fetch.sv", "rtl/dsd_job_decode.sv", "rtl/dsd_regs.sv"],
                 "job_proc"),
    "input_buf": (["rtl/dsd_input_buf.sv", "rtl/dsd_input_chan.sv", "rtl/dsd_input_rx.sv",
                   "rtl/dsd_input_group.sv", "rtl/dsd_input_drain.sv", "rtl/dsd_input_seq.sv"], "input_buf"),
    "input_apri": (["rtl/dsd_input_apri.sv", "rtl/dsd_input_unpack.sv", "rtl/dsd_input_apri_path.sv",
                    "rtl/dsd_input_seq.sv"],
                   "input_apri"),
    "rotate": (["rtl/dsd_rotate.sv"], "rotate"),
    "qr": (["rtl/dsd_qr.sv", "rtl/dsd_qr_gram.sv", "rtl/dsd_qr_gram_lane.sv", "rtl/dsd_qr_rsqrt.sv",
            "rtl/dsd_qr_scale.sv", "rtl/dsd_qr_solve.sv", "rtl/dsd_qr_update.sv", "rtl/dsd_qr_filter.sv",
            "rtl/dsd_qr_dot2.sv"], "qr"),
    "engine": (["rtl/dsd_engine.sv", "rtl/dsd_node_metric.sv", "rtl/dsd_sibling_metric.sv", "rtl/dsd_node_entry.sv",
                "rtl/dsd_s1_engine.sv", "rtl/dsd_s2_engine.sv", "rtl/dsd_engine_pkg.sv"], "engine"),
    "dispatch": (["rtl/dsd_dispatch.sv", "rtl/dsd_dispatch_wait.sv"], "dispatch"),
    "llr": (["rtl/dsd_llr.sv"], "llr"),
    "health": (["rtl/dsd_health.sv"], "health"),
    "classifier": (["rtl/dsd_classifier.sv", "rtl/dsd_classifier_walk.sv"], "classifier"),
}

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|enable|flush|last|count|pointer|full|empty|idle|busy|done|abort)\b|_(valid|ready|en|q)\b")
SKIP = re.compile(r"^\s*(//|input|output|logic|localparam|parameter|import|module|end|typedef|assert|assume|cover|for|`)")


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the tree.\n")
        handle.write("# Drawn by dv/mutants/mutants.py draw; rows are only added.\n")
        handle.write("#" + "\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def candidates(files):
    found = []
    for path in files:
        full = os.path.join(ROOT, path)
        if not os.path.exists(full):
            continue
        with open(full) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0]
                if SKIP.match(code) or "rst_n" in code or not code.strip():
                    continue
                usable = [op for op in OPERATORS if re.search(op[1], code)]
                if usable:
                    kind = "control" if CONTROL.search(code) else "data"
                    found.append((path, number, kind, text.rstrip("\n")))
    return found


def shuf(lines, count, seed):
    """Draw lines with shuf so the draw is the standard tool's, seeded."""
    if not lines or count <= 0:
        return []
    source = os.path.join("/tmp", f"mutants_seed_{seed}")
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    text = "\n".join(f"{i}" for i in range(len(lines)))
    picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True).stdout.split()
    return [lines[int(i)] for i in picked]


def draw(args):
    rows = read_table()
    files, test = UNITS[args.unit]
    if args.file:
        if args.file not in files:
            print(f"mutants: {args.file} is not a file of unit {args.unit}")
            return 1
        files = [args.file]
    pool = candidates(files)
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in pool if (c[0], str(c[1])) not in taken]
    control = [c for c in pool if c[2] == "control"]
    data = [c for c in pool if c[2] == "data"]
    half = (args.count + 1) // 2 if args.control is None else min(args.control, args.count)
    picked = shuf(control, half, args.seed) + shuf(data, args.count - half, args.seed + 1)
    rng = random.Random(args.seed)
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    for path, number, kind, text in picked:
        usable = [op for op in OPERATORS if re.search(op[1], text.split("//")[0])]
        name, pattern, replacement = rng.choice(usable)
        new = re.sub(pattern, replacement, text, count=1)
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": path, "line": number,
                     "kind": kind, "old": text.strip(), "new": new.strip(), "test": test, "waiver": ""})
        next_id += 1
    write_table(rows)
    print(f"drew {len(picked)} mutants for {args.unit}")
    return 0


def run_one(row, build, test_specs, sim):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # A line that moved is still the same line; find it when its text is unique
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone"
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    flist, top, options = test_specs[row["test"]]
    check = subprocess.run(sim + ["--lint-only", "-f", flist, "--top", top], cwd=work,
                           capture_output=True, text=True)
    if check.returncode != 0:
        return row, "does not build"
    try:
        result = subprocess.run(sim + ["-f", flist, "--top", top, "--seed", "1", "+seed=1"] + options, cwd=work,
                                capture_output=True, text=True, timeout=900)
    except subprocess.TimeoutExpired:
        return row, "wall-clock time-out (no kill)"
    with open(os.path.join(work, "test.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    passed = result.returncode == 0 and re.search(r"^TEST PASSED", result.stdout, re.M)
    return row, "survived" if passed else "killed"


def make_settings():
    """Simulator command and unit-test specs as the Makefile sets them for make test."""
    rule = "mutant-settings: ; @printf '%s\\n' '$(SIM_RUN)' '$(UNIT_TESTS)'"
    result = subprocess.run(["make", "-s", "--no-print-directory", "-C", ROOT, f"--eval={rule}", "mutant-settings"],
                            capture_output=True, text=True)
    lines = result.stdout.splitlines()
    if result.returncode != 0 or len(lines) != 2:
        sys.exit("mutants: could not read SIM_RUN and UNIT_TESTS from the Makefile\n" + result.stderr)
    return lines[0], lines[1]


def unit_specs(text):
    """name:filelist:top[:options] as dv/run_tests.sh reads them, options split at commas."""
    specs = {}
    for spec in text.split():
        name, flist, top, *rest = spec.split(":", 3)
        specs[name] = (flist, top, [o for o in rest[0].split(",") if o] if rest else [])
    return specs


def run(args):
    rows = read_table()
    sim_run = os.environ.get("SIM_RUN", "")
    unit_tests = args.unit_tests
    if not sim_run or unit_tests is None:
        make_sim_run, make_unit_tests = make_settings()
        sim_run = sim_run or make_sim_run
        unit_tests = make_unit_tests if unit_tests is None else unit_tests
    sim = sim_run.split()
    specs = unit_specs(unit_tests)
    enabled = set(os.environ.get("MUTANT_UNITS", " ".join(UNITS)).split())
    known = set(os.environ.get("MUTANT_KNOWN_ISSUES", "").split())
    rows = [r for r in rows if r["unit"] in enabled and (not args.ids or r["id"] in args.ids)]
    if not rows:
        print("mutants: no rows for the enabled units and ids")
        return 1
    missing = set(args.ids) - {r["id"] for r in rows}
    if missing:
        print("mutants: ids not in the table or their unit not enabled: " + " ".join(sorted(missing)))
        return 1
    unknown = sorted({r["test"] for r in rows} - set(specs))
    if unknown:
        print("mutants: tests not among the unit tests: " + " ".join(unknown))
        return 1
    if not sim:
        print("mutants: no simulator command")
        return 1
    os.makedirs(args.build, exist_ok=True)
    bad = 0
    known_left = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, verdict in pool.map(lambda r: run_one(r, args.build, specs, sim), rows):
            proof = os.path.join(ROOT, "dv", "mutants", "eqy", row["id"] + ".eqy")
            waived = verdict == "survived" and row["waiver"]
            listed = verdict == "survived" and not waived and row["id"] in known
            proved = verdict == "survived" and not waived and not listed and os.path.exists(proof)
            note = f" ({row['waiver']})" if waived else ""
            note += " (equivalence job eqy/" + row["id"] + ".eqy, run by prove.py)" if proved else ""
            note += " (no finished equivalence proof, listed as a known issue in the README)" if listed else ""
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}{note}")
            if listed:
                known_left += 1
            elif verdict != "killed" and not waived and not proved:
                bad += 1
    if known_left:
        print(f"{known_left} survivors listed as known issues, not counted below")
    print(f"{len(rows) - bad - known_left} passed, {bad} failed")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    one = sub.add_parser("draw")
    one.add_argument("--unit", required=True, choices=sorted(UNITS))
    one.add_argument("--count", type=int, default=3)
    one.add_argument("--seed", type=int, default=1)
    one.add_argument("--file", help="draw from this one file of the unit")
    one.add_argument("--control", type=int,
                     help="control lines in the draw (default: half, rounded up); the rest are data lines")
    two = sub.add_parser("run")
    two.add_argument("--build", default="build/mutants")
    two.add_argument("--jobs", type=int, default=4)
    two.add_argument("--unit-tests", help="unit-test specs as in make test (default: the Makefile's UNIT_TESTS)")
    two.add_argument("ids", nargs="*", help="mutant ids (default: every row)")
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
