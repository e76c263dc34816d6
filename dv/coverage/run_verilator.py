#!/usr/bin/env python3
"""Build the testbenches in Verilator with coverage and run the tests on them."""

import argparse
import collections
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

VERILATOR_OPTIONS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # Gate optimisation takes most of the top-level testbench's conversion time
    "-fno-gate",
]

TESTBENCH_VLT = "dv/coverage/testbench.vlt"

# The top-level testbench gives large C++ files, which compile far faster
# without optimization
OPT_FLAGS = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]


def make_flags():
    # Every build shares the runtime objects through the compiler cache
    flags = list(OPT_FLAGS)
    if shutil.which("ccache"):
        flags.append("OBJCACHE=ccache")
    return flags


def parse_spec(spec, random_init):
    """Split name:filelist:top[:options] into build and run options."""
    fields = spec.split(":", 3)
    if len(fields) < 3:
        raise ValueError(f"malformed test spec {spec!r}")
    name, filelist, top = fields[:3]
    options = [o for o in fields[3].split(",") if o] if len(fields) > 3 else []
    build, plusargs, rand = [], [], False
    index = 0
    while index < len(options):
        option = options[index]
        if random_init and options[index:index + len(random_init)] == random_init:
            # The unit named after the random-start options is the whole model here
            if index + len(random_init) >= len(options):
                raise ValueError(f"{name}: random start without a unit")
            rand = True
            index += len(random_init) + 1
            continue
        if option.startswith("+"):
            plusargs.append(option)
        elif option.startswith("-G"):
            build.append(option)
        else:
            raise ValueError(f"{name}: option {option!r} has no Verilator counterpart")
        index += 1
    return {"name": name, "filelist": filelist, "top": top,
            "build": tuple(build), "plusargs": plusargs, "rand": rand}


def build_name(test):
    suffix = "".join("_" + b[2:].replace("=", "_") for b in test["build"])
    return f"{test['top']}{suffix}"


def run_build(key, root, out, jobs):
    filelist, top, build = key
    folder = os.path.join(out, "obj", build_name({"top": top, "build": build}))
    log = folder + ".build.log"
    os.makedirs(folder, exist_ok=True)
    command = (["verilator"] + VERILATOR_OPTIONS +
               ["--top-module", top, TESTBENCH_VLT, "-f", filelist, *build,
                "-Mdir", folder, "-j", str(jobs), "--build-jobs", str(jobs),
                "-MAKEFLAGS", " ".join(make_flags())])
    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(c) for c in command) + "\n")
        handle.flush()
        status = subprocess.call(command, cwd=root, stdout=handle, stderr=subprocess.STDOUT)
    binary = os.path.join(folder, "V" + top)
    ok = status == 0 and os.path.exists(binary)
    return ok, binary, log, time.monotonic() - start


def run_test(test, binary, root, out, timeout, seed):
    log = os.path.join(out, test["name"] + ".log")
    coverage = os.path.join(out, "cov", test["name"] + ".dat")
    if os.path.exists(coverage):
        os.remove(coverage)
    command = [binary, f"+seed={seed}", f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{coverage}", *test["plusargs"]]
    if test["rand"]:
        command.append("+verilator+rand+reset+2")
    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(c) for c in command) + "\n")
        handle.flush()
        try:
            status = subprocess.call(command, cwd=root, stdout=handle,
                                     stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            handle.write(f"\ntime-out after {timeout} s\n")
            status = -1
    with open(log, errors="replace") as handle:
        passed = any(line.startswith("TEST PASSED") for line in handle)
    ok = status == 0 and passed and os.path.exists(coverage)
    return ok, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--random-init", default="",
                        help="the simulator's random-start options, comma separated")
    parser.add_argument("--known", default="", help="tests that fail as listed known issues")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", "900")))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("specs", nargs="+")
    args = parser.parse_args()

    root = os.getcwd()
    out = os.path.abspath(args.out)
    os.makedirs(os.path.join(out, "cov"), exist_ok=True)
    for stale in os.listdir(os.path.join(out, "cov")):
        os.remove(os.path.join(out, "cov", stale))
    random_init = [o for o in args.random_init.split(",") if o]
    known = set(args.known.split())
    tests = [parse_spec(s, random_init) for s in args.specs]

    # One build per file list, top and parameter set
    per_list = collections.Counter(t["filelist"] for t in tests)
    keys = sorted({(t["filelist"], t["top"], t["build"]) for t in tests},
                  key=lambda k: (-per_list[k[0]], k))
    lock = threading.Lock()
    results = {}

    def say(text):
        with lock:
            print(text, flush=True)

    # Tests start as soon as their build is done, the largest builds first
    # Conversion is single-threaded, so builds run side by side
    build_jobs = 2
    builders = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    runners = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    pending = []

    def test_task(test, binary):
        ok, seconds = run_test(test, binary, root, out, args.timeout, args.seed)
        results[test["name"]] = ok
        say(f"{'PASS' if ok else 'FAIL'} {test['name']} ({seconds:.0f} s)")

    def build_task(key):
        ok, binary, log, seconds = run_build(key, root, out, build_jobs)
        say(f"built {build_name({'top': key[1], 'build': key[2]})} "
            f"({'ok' if ok else 'failed'}, {seconds:.0f} s)")
        for test in tests:
            if (test["filelist"], test["top"], test["build"]) != key:
                continue
            if ok:
                with lock:
                    pending.append(runners.submit(test_task, test, binary))
            else:
                results[test["name"]] = False
                say(f"FAIL {test['name']} (build failed, see {os.path.relpath(log, root)})")

    for future in [builders.submit(build_task, k) for k in keys]:
        future.result()
    builders.shutdown()
    for future in pending:
        future.result()
    runners.shutdown()

    passed = failed = known_failed = 0
    for test in tests:
        if results.get(test["name"]):
            passed += 1
        elif test["name"] in known:
            known_failed += 1
            print(f"known issue: {test['name']} fails (listed in doc/verification.rst)")
        else:
            failed += 1
    if known_failed:
        print(f"{known_failed} known issues failed as listed, not counted below")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
