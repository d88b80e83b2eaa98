#!/usr/bin/env python3
"""Build and run the tests listed in dv/lists/*.tests with Verilator."""
import argparse
import concurrent.futures
import hashlib
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BAD = re.compile(r"TEST FAILED|%Error|Assertion failed|%Fatal")
VERILATOR_FLAGS = [
    "--cc",
    "--exe",
    "--main",
    "--timing",
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-O2",
]
# Code that runs once (constructors, reset values, coverage setup) goes into the __Slow files,
# which are compiled at -O0 because optimizing them costs build time and saves no run time.
OPT_FLAGS = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]
COVERAGE_FLAGS = [
    "--coverage-line",
    "--coverage-user",
    "dv/coverage/dzh_cov.vlt",
    "dv/coverage/dzh_cov_exit.cpp",
    "-CFLAGS", "-DVL_USER_STOP",
]
# inputs of every build and run, for the staleness check of make coverage
SOURCE_DIRS = ["rtl", "dv", "scripts/run_tests.py"]
SOURCE_SKIP = ["dv/lists", "dv/mutants.tsv", "dv/eqy", "dv/coverage/exclusions.tsv"]


def source_digest():
    digest = hashlib.sha1()
    files = []
    for entry in SOURCE_DIRS:
        path = ROOT / entry
        files.extend(sorted(p for p in path.rglob("*") if p.is_file()) if path.is_dir() else [path])
    for path in files:
        relative = path.relative_to(ROOT).as_posix()
        if any(relative == skip or relative.startswith(skip + "/") for skip in SOURCE_SKIP):
            continue
        digest.update(relative.encode() + b"\0" + path.read_bytes() + b"\0")
    return digest.hexdigest()


class Test:
    def __init__(self, name, build, top, flist, plusargs, source):
        self.name = name
        self.build = build
        self.top = top
        self.flist = flist
        self.plusargs = plusargs
        self.source = source

    def key(self, coverage=False):
        text = f"{self.build}|{self.top}|{self.flist}"
        suffix = "_cov" if coverage else ""
        return f"{self.top}_{self.build}_{hashlib.sha1(text.encode()).hexdigest()[:8]}{suffix}"

    def line(self):
        return " ".join([self.name, self.build, self.top, self.flist, *self.plusargs])


def read_lists(paths):
    tests = []
    for path in paths:
        for number, line in enumerate(path.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 4 or words[1] not in ("small", "large"):
                raise SystemExit(f"{path}:{number}: expected '<name> <small|large> <top> <file list> [plusargs]'")
            tests.append(Test(words[0], words[1], words[2], words[3], words[4:], path.name))
    return tests


def read_known(paths):
    known = {}
    for path in paths:
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


LONG_FUNCTION = 50000
FUNCTION_START = re.compile(r"^[A-Za-z].*\) \{$")
COVERAGE_SETUP = re.compile(r"^VL_ATTR_COLD void .*_configure_coverage\(")
LONG_COVERAGE_SETUP = 2000


def longest_function(path):
    longest = start = 0
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle):
            if FUNCTION_START.match(line):
                longest = max(longest, number - start)
                start = number
        longest = max(longest, number - start)
    return longest


def long_coverage_setup(path):
    start = None
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle):
            if start is not None and FUNCTION_START.match(line):
                break
            if COVERAGE_SETUP.match(line):
                start = number
    return start is not None and number - start > LONG_COVERAGE_SETUP


CLASS_LIST = re.compile(r"^(VM_(?:CLASSES|SUPPORT)_(?:FAST|SLOW)) \+= \\$")
SMALL_FILE = 100000
GROUP_FILES = 12


def class_lists(path):
    lists = {}
    current = None
    for line in path.read_text().splitlines():
        match = CLASS_LIST.match(line)
        if match:
            current = lists.setdefault(match.group(1), [])
        elif current is not None and line.strip():
            current.append(line.strip().rstrip("\\").strip())
        else:
            current = None
    return lists


def grouped_classes(obj, prefix, long_objects):
    classes = obj / f"{prefix}_classes.mk"
    if "VM_PARALLEL_BUILDS = 1" not in classes.read_text():
        return []
    lists = class_lists(classes)
    settings = []
    for speed in ("FAST", "SLOW"):
        kept, small = [], []
        for name in lists.get(f"VM_CLASSES_{speed}", []) + lists.get(f"VM_SUPPORT_{speed}", []):
            source = obj / f"{name}.cpp"
            if source.stat().st_size > SMALL_FILE or f"{name}.o" in long_objects:
                kept.append(name)
            else:
                small.append(name)
        for number, start in enumerate(range(0, len(small), GROUP_FILES)):
            members = small[start:start + GROUP_FILES]
            group = f"{prefix}__group_{speed.lower()}_{number}"
            (obj / f"{group}.cpp").write_text("".join(f'#include "{name}.cpp"\n' for name in members))
            kept.append(group)
        settings += [f"VM_CLASSES_{speed}={' '.join(kept)}", f"VM_SUPPORT_{speed}="]
    return settings


def cores():
    return len(os.sched_getaffinity(0))


class JobServer:
    """Tokens on a named pipe in the GNU make jobserver protocol, shared by every build and run."""

    def __init__(self, jobs, folder):
        self.jobs = jobs
        folder.mkdir(parents=True, exist_ok=True)
        self.path = folder / f"jobserver.{os.getpid()}"
        self.path.unlink(missing_ok=True)
        os.mkfifo(self.path)
        self.fd = os.open(self.path, os.O_RDWR)
        os.write(self.fd, b"+" * jobs)

    def acquire(self):
        while True:
            try:
                token = os.read(self.fd, 1)
            except InterruptedError:
                continue
            if token:
                return token

    def release(self, token):
        os.write(self.fd, token)

    def make_flags(self):
        return f"-j{self.jobs} --jobserver-auth=fifo:{self.path}"

    def close(self):
        os.close(self.fd)
        self.path.unlink(missing_ok=True)


def build_env(jobserver):
    env = dict(os.environ)
    env.pop("MFLAGS", None)
    env["MAKEFLAGS"] = jobserver.make_flags()
    # ccache hashes paths relative to the tree, so a mutant copy hits the objects of the clean build
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        env["CCACHE_BASEDIR"] = str(ROOT)
        env["CCACHE_NOHASHDIR"] = "1"
    return env


def build(key, test, out_dir, jobserver, coverage):
    obj = out_dir / key
    obj.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, *(COVERAGE_FLAGS if coverage else []), "--Mdir", str(obj),
           "--top-module", test.top, "-o", "sim", "-f", test.flist]
    if test.build == "small":
        cmd.insert(1, "+define+DZH_BUILD_SMALL")
    log = obj / "build.log"
    token = jobserver.acquire()
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
            if result.returncode == 0:
                # Verilator inlines every testbench task into the initial block that calls it, and gcc
                # takes over ten minutes to optimize such a function, so files holding one build at -O0,
                # without the precompiled headers. The coverage setup of the top-level
                # testbench is one function of some 25,000 lines that runs once, so it goes the same way.
                slow = [p.with_suffix(".o").name for p in sorted(obj.glob("*.cpp"))
                        if longest_function(p) > LONG_FUNCTION or long_coverage_setup(p)]
                # The flags are private so that a precompiled header made for one of these files keeps
                # the flags of the others. The headers and the long files are the first goals, to start
                # the longest compiles early.
                rules = [f"{name}: private CPPFLAGS += -O0\n{name}: private VK_PCH_I_FAST =\n"
                         f"{name}: private VK_PCH_I_SLOW =\n" for name in slow]
                (obj / "long_functions.mk").write_text("".join(rules))
                headers = [f"V{test.top}__pch.h.{kind}.gch" for kind in ("fast", "slow")
                           if (obj / f"V{test.top}__pch.h").exists()]
                # Each compile of a generated file loads the precompiled header of the whole model,
                # which costs more than compiling most of the small files, so those are compiled
                # a dozen to a translation unit.
                groups = grouped_classes(obj, f"V{test.top}", slow)
                make = ["make", "-C", str(obj), "-f", f"V{test.top}.mk", "-f", "long_functions.mk",
                        *OPT_FLAGS, *groups, *headers, *slow, "default"]
                result = subprocess.run(make, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                        env=build_env(jobserver))
    finally:
        jobserver.release(token)
    return key, result.returncode == 0 and (obj / "sim").exists(), time.time() - start, log


def run(test, out_dir, seed, timeout, coverage, jobserver):
    token = jobserver.acquire()
    try:
        return run_test(test, out_dir, seed, timeout, coverage)
    finally:
        jobserver.release(token)


def run_test(test, out_dir, seed, timeout, coverage):
    obj = out_dir / test.key(coverage)
    run_dir = out_dir / "run" / test.name
    run_dir.mkdir(parents=True, exist_ok=True)
    data = run_dir / "coverage.dat"
    data.unlink(missing_ok=True)
    (run_dir / "result.json").unlink(missing_ok=True)
    plusargs = [a.replace("$ROOT", str(ROOT)) for a in test.plusargs]
    cmd = [str(obj / "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+root={ROOT}",
           f"+out={run_dir}", *plusargs]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{data}")
    log = run_dir / "sim.log"
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    text = log.read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and not BAD.search(text)
    latency = [line for line in text.splitlines() if line.startswith("LATENCY")]
    return test, passed, code, time.time() - start, log, latency


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", nargs="*", default=None, help="test names to run")
    parser.add_argument("--list", nargs="*", default=None, help="test list files")
    parser.add_argument("--out", default="build/tests")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=cores())
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and covergroup coverage and keep each test's data")
    parser.add_argument("--build-only", action="store_true", help="build the testbenches of the selected tests")
    args = parser.parse_args()

    lists = [pathlib.Path(p) for p in args.list] if args.list else sorted((ROOT / "dv/lists").glob("*.tests"))
    tests = read_lists(lists)
    known = read_known(sorted((ROOT / "dv/lists").glob("*.known")))
    if args.only is not None:
        unknown = set(args.only) - {t.name for t in tests}
        if unknown:
            raise SystemExit("no such test: " + ", ".join(sorted(unknown)))
        tests = [t for t in tests if t.name in args.only]
    if not tests:
        raise SystemExit("no tests selected")
    names = [t.name for t in tests]
    if len(names) != len(set(names)):
        raise SystemExit("duplicate test names")

    out_dir = (ROOT / args.out).resolve()
    digest = source_digest()
    started = time.time()
    builds = {}
    # the top-level testbenches take longest to build, so they start first
    for test in sorted(tests, key=lambda t: (t.top != "dzh_top_tb", t.build != "large")):
        builds.setdefault(test.key(args.coverage), test)
    if args.build_only:
        tests = []

    # Builds, their makes and the runs draw on one set of tokens, one per job. The runs of a
    # testbench are queued as soon as it is built, behind the builds still waiting.
    jobserver = JobServer(args.jobs, out_dir)
    built = {}
    runs = []
    try:
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            futures = [pool.submit(build, key, test, out_dir, jobserver, args.coverage)
                       for key, test in builds.items()]
            for future in concurrent.futures.as_completed(futures):
                key, ok, seconds, log = future.result()
                built[key] = ok
                print(f"build {key}: {'ok' if ok else 'FAILED'} ({seconds:.0f} s){'' if ok else ' see ' + str(log)}",
                      flush=True)
                if ok:
                    runs += [pool.submit(run, t, out_dir, args.seed, args.timeout, args.coverage, jobserver)
                             for t in tests if t.key(args.coverage) == key]
            build_seconds = time.time() - started
            results = [f.result() for f in runs]
    finally:
        jobserver.close()
    if args.build_only:
        return 0 if all(built.values()) else 1
    for test in tests:
        if not built[test.key(args.coverage)]:
            results.append((test, False, "build", 0.0, None, []))

    # make coverage takes a test's data only with a result that matches the current sources
    for test, ok, code, seconds, log, latency in results:
        run_dir = out_dir / "run" / test.name
        run_dir.mkdir(parents=True, exist_ok=True)
        if code == "build":
            (run_dir / "coverage.dat").unlink(missing_ok=True)
        result = {"test": test.line(), "build": test.key(args.coverage), "coverage": args.coverage,
                  "sources": digest, "seed": args.seed, "passed": ok, "known": test.name in known,
                  "code": str(code), "seconds": round(seconds, 1), "finished": time.time()}
        (run_dir / "result.json").write_text(json.dumps(result, indent=1) + "\n")

    passed = failed = known_failed = fixed = 0
    for test, ok, code, seconds, log, latency in sorted(results, key=lambda r: r[0].name):
        for line in latency:
            print(f"{test.name}: {line}")
        if ok and test.name in known:
            fixed += 1
            passed += 1
            print(f"PASS  {test.name} ({seconds:.0f} s), listed as a known issue: remove it from the list")
        elif ok:
            passed += 1
            print(f"PASS  {test.name} ({seconds:.0f} s)")
        elif test.name in known:
            known_failed += 1
            print(f"KNOWN {test.name} ({code}): {known[test.name]}")
        else:
            failed += 1
            print(f"FAIL  {test.name} ({code}) see {log}")
    print(f"known issues failing: {known_failed}")
    run_seconds = sum(r[3] for r in results)
    print(f"builds done after {build_seconds:.0f} s wall, runs {run_seconds:.0f} s summed over tests")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
