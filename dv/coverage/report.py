#!/usr/bin/env python3
"""Merge the Verilator coverage of the tests and check line, branch and cover point figures."""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def read_points(path):
    """Yield (fields, count) for every point of a Verilator coverage file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line {line[:80]!r}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            yield fields, int(match.group(2))


def read_exclusions(path):
    """Exclusions are 'file:line reason', one a line; every one needs its reason."""
    exclusions = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            place, _, reason = text.partition(" ")
            file_name, _, line_number = place.rpartition(":")
            if not file_name or not line_number.isdigit() or not reason.strip():
                raise ValueError(f"{path}:{number}: expected 'file:line reason'")
            exclusions[(file_name, int(line_number))] = reason.strip()
    return exclusions


def required_cover_points(path):
    """Points of the table under 'Cover points': names in double backquotes in
    the first column, with <...> standing for any part of a name. A row whose
    test column reads 'none' is listed for no test and not required."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    inside = False
    borders = 0
    rows = []
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and set(lines[index + 1]) == {"-"} and len(lines[index + 1]) >= len(line) > 0:
            inside = line.strip() == "Cover points"
            borders = 0
            continue
        if not inside:
            continue
        if re.match(r"^=+( +=+)+$", line):
            borders += 1
            last_column = line.rindex(" =") + 1
            continue
        # Rows lie between the second and the third border line
        if borders != 2 or not line.strip():
            continue
        first = line.split(" ", 1)[0] if line.startswith("``") else ""
        names = re.findall(r"``([^`]+)``", first)
        tests = line[last_column:].strip()
        # A name ending in a comma goes on with the next line's name
        if names and not (rows and rows[-1]["open"]):
            rows.append({"names": names, "tests": tests, "open": first.endswith(",")})
        elif rows:
            rows[-1]["names"] += names
            rows[-1]["tests"] = (rows[-1]["tests"] + " " + tests).strip()
            rows[-1]["open"] = first.endswith(",")
    required, unlisted = [], []
    for row in rows:
        target = unlisted if row["tests"].split(",")[0].strip() == "none" else required
        target += row["names"]
    return required, unlisted


def logged_cover_counts(inputs):
    """Sum of the 'COVER name hits' lines in the log of every test that has a
    coverage file."""
    counts = collections.defaultdict(int)
    pattern = re.compile(r"^COVER (\w+) (\d+)")
    for data in inputs:
        log = os.path.join(os.path.dirname(os.path.dirname(data)),
                           os.path.splitext(os.path.basename(data))[0] + ".log")
        if not os.path.exists(log):
            raise ValueError(f"{log}: no log beside the coverage file {data}")
        with open(log, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                match = pattern.match(line)
                if match:
                    counts[match.group(1)] += int(match.group(2))
    return counts


def name_pattern(name):
    return re.compile("^" + re.sub(r"<[^>]*>", r"\\w+", re.escape(name).replace(r"\<", "<")
                                   .replace(r"\>", ">")) + "$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan")
    parser.add_argument("--source", default="rtl/")
    args = parser.parse_args()

    inputs = sorted(glob.glob(os.path.join(args.out, "cov", "*.dat")))
    if not inputs:
        print("coverage: no coverage data")
        return 1
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged, *inputs], check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    # Points of one source position count once over instances and testbenches
    design = collections.defaultdict(int)
    user = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    for fields, count in read_points(merged):
        kind = fields.get("t")
        source = fields.get("f", "")
        if kind in ("line", "branch") and source.startswith(args.source):
            key = (kind, source, int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            design[key] += count
        elif kind == "user":
            user[(fields.get("o", ""), source, int(fields["l"]))] += count
        elif kind == "covergroup":
            bins[(fields.get("h", ""), source, int(fields["l"]))] += count

    exclusions = read_exclusions(args.exclusions)
    used = set()
    figures = {}
    missed = []
    for kind in ("line", "branch"):
        total = hit = excluded = 0
        for key, count in sorted(design.items(), key=lambda item: item[0][1:]):
            if key[0] != kind:
                continue
            if (key[1], key[2]) in exclusions:
                used.add((key[1], key[2]))
                excluded += 1
                continue
            total += 1
            if count:
                hit += 1
            else:
                missed.append(key)
        figures[kind] = (hit, total, excluded)

    status = 0
    stale = sorted(set(exclusions) - used)
    for file_name, line_number in stale:
        print(f"coverage: exclusion {file_name}:{line_number} matches no coverage point")
        status = 1

    with open(os.path.join(args.out, "missed.txt"), "w", encoding="utf-8") as handle:
        for kind, source, line_number, column, label in missed:
            handle.write(f"{source}:{line_number}:{column} {kind} {label}\n")

    for kind, target in (("line", LINE_TARGET), ("branch", BRANCH_TARGET)):
        hit, total, excluded = figures[kind]
        if total == 0:
            print(f"coverage: no {kind} points in {args.source}")
            status = 1
            continue
        percent = 100.0 * hit / total
        verdict = "met" if percent >= target else "MISSED"
        print(f"{kind} coverage of {args.source}: {percent:.2f} % ({hit} of {total} points, "
              f"{excluded} excluded), target {target:.0f} % {verdict}")
        if percent < target:
            status = 1

    hit_points = sorted(k for k, c in user.items() if c)
    missed_points = sorted(k for k, c in user.items() if not c)
    print(f"user cover points: {len(hit_points)} hit, {len(missed_points)} missed")
    for label, source, line_number in missed_points:
        print(f"  missed {label} ({source}:{line_number})")
    bins_hit = sum(1 for c in bins.values() if c)
    print(f"covergroup bins: {bins_hit} hit, {len(bins) - bins_hit} missed")
    required, unlisted = required_cover_points(args.plan) if args.plan else ([], [])
    if args.plan and not required:
        print("user cover points: the test plan names no required cover point")
        status = 1
    labels = collections.defaultdict(int)
    for (label, _, _), count in user.items():
        labels[label] += count
        # The shared cover macro labels a point cover_<name>
        if label.startswith("cover_"):
            labels[label[len("cover_"):]] += count
    # Verilator keeps one point for all copies of a cover in a generate loop
    # (level<k>_<mod>), so the counts by name that each test prints from its
    # cover package are added from the same tests' logs.
    for name, count in logged_cover_counts(inputs).items():
        labels[name] += count
    hit_required = 0
    for name in required:
        pattern = name_pattern(name)
        matches = [label for label in labels if pattern.match(label)]
        if not matches:
            print(f"required cover point {name} is not in the coverage data")
            status = 1
            continue
        for label in sorted(matches):
            if labels[label] == 0:
                print(f"required cover point {label} was never hit")
                status = 1
            else:
                hit_required += 1
    if args.plan:
        print(f"test plan cover points: {hit_required} required points hit; "
              f"not required, listed for no test: {', '.join(unlisted) or 'none'}")
    print(f"missed design points are listed in {os.path.join(args.out, 'missed.txt')}")
    return status


if __name__ == "__main__":
    sys.exit(main())
