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
    "--cc", "--exe", "--main", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # Gate optimisation takes most of the top-level testbench's conversion time
    "-fno-gate",
    "--output-split", "20000", "--output-split-cfuncs", "2000",
]

TESTBENCH_VLT = "dv/coverage/testbench.vlt"

OPT_FLAGS = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]


def make_flags():
    # Every build shares the runtime objects through the compiler cache
    flags = list(OPT_FLAGS)
    if shutil.which("ccache"):
        flags.append("OBJCACHE=ccache")
    return flags


class Jobserver:
    """A make jobserver shared by every conversion, compile and test, so that
    no more than --jobs of them run at once whatever mix of builds is open."""

    def __init__(self, folder, jobs):
        self.path = os.path.join(folder, "jobserver.fifo")
        if os.path.exists(self.path):
            os.remove(self.path)
        os.mkfifo(self.path)
        self.fd = os.open(self.path, os.O_RDWR)
        os.write(self.fd, b"+" * jobs)

    def run(self, command, **options):
        """Run a command on one token (a make joins the server for more) and
        give its status and its time after the wait for the token."""
        token = os.read(self.fd, 1)
        start = time.monotonic()
        try:
            env = dict(os.environ, MAKEFLAGS=f"-j --jobserver-auth=fifo:{self.path}")
            return subprocess.call(command, env=env, **options), time.monotonic() - start
        finally:
            os.write(self.fd, token)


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


def build_name(key):
    """Folder name of a build: the top, the file list unless it is files.f,
    and the parameters."""
    filelist, top, build = key
    stem = os.path.splitext(os.path.basename(filelist))[0]
    name = top if stem == "files" else f"{top}_{stem}"
    return name + "".join("_" + b[2:].replace("=", "_") for b in build)


def largest_function(folder):
    """Size in bytes and name of the largest function in the generated C++."""
    best = (0, "")
    header = re.compile(r"^[A-Za-z][^;]*\)\s*(const\s*)?\{\s*$")
    for name in os.listdir(folder):
        if not name.endswith(".cpp"):
            continue
        current, size = None, 0
        with open(os.path.join(folder, name), encoding="utf-8", errors="replace") as handle:
            for line in handle:
                if current is None:
                    if header.match(line):
                        current, size = line, len(line)
                    continue
                size += len(line)
                if line.startswith("}"):
                    best = max(best, (size, current.split("(")[0].split()[-1]))
                    current = None
    return best


def run_build(key, root, out, jobserver):
    filelist, top, build = key
    folder = os.path.join(out, "obj", build_name(key))
    log = folder + ".build.log"
    os.makedirs(folder, exist_ok=True)
    convert = (["verilator"] + VERILATOR_OPTIONS +
               ["--top-module", top, TESTBENCH_VLT, "-f", filelist, *build, "-Mdir", folder])
    compile_ = ["make", "-C", folder, "-f", f"V{top}.mk", *make_flags()]
    binary = os.path.join(folder, "V" + top)
    if os.path.exists(binary):
        os.remove(binary)
    times = []
    status = 0
    with open(log, "w") as handle:
        for command in (convert, compile_):
            handle.write(" ".join(shlex.quote(c) for c in command) + "\n")
            handle.flush()
            status, seconds = jobserver.run(command, cwd=root, stdout=handle,
                                            stderr=subprocess.STDOUT)
            times.append(seconds)
            if status != 0:
                break
    ok = status == 0 and os.path.exists(binary)
    size, function = largest_function(folder)
    summary = ", ".join(f"{what} {seconds:.0f} s" for what, seconds in zip(("conversion", "C++"), times))
    summary += f", largest function {size / 1e6:.2f} MB ({function})"
    return ok, binary, log, summary


def run_test(test, binary, root, out, timeout, seed, jobserver):
    log = os.path.join(out, test["name"] + ".log")
    coverage = os.path.join(out, "cov", test["name"] + ".dat")
    if os.path.exists(coverage):
        os.remove(coverage)
    command = [binary, f"+seed={seed}", f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{coverage}", *test["plusargs"]]
    if test["rand"]:
        command.append("+verilator+rand+reset+2")
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(c) for c in command) + "\n")
        handle.flush()
        try:
            status, seconds = jobserver.run(command, cwd=root, stdout=handle,
                                            stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            handle.write(f"\ntime-out after {timeout} s\n")
            status, seconds = -1, timeout
    with open(log, errors="replace") as handle:
        passed = any(line.startswith("TEST PASSED") for line in handle)
    ok = status == 0 and passed and os.path.exists(coverage)
    return ok, seconds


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

    # Builds run side by side, the largest first, and each build's tests start
    # as soon as it is done. The jobserver holds the whole run to --jobs.
    jobserver = Jobserver(out, args.jobs)
    builders = concurrent.futures.ThreadPoolExecutor(max_workers=len(keys))
    runners = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    pending = []

    def test_task(test, binary):
        ok, seconds = run_test(test, binary, root, out, args.timeout, args.seed, jobserver)
        results[test["name"]] = ok
        say(f"{'PASS' if ok else 'FAIL'} {test['name']} ({seconds:.0f} s)")

    def build_task(key):
        ok, binary, log, summary = run_build(key, root, out, jobserver)
        say(f"built {build_name(key)} "
            f"({'ok' if ok else 'failed'}: {summary})")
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
