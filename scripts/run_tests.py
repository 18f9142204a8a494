#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
# Top-level folders come first, so their long builds and tests start before the unit benches.
TEST_ROOTS = ("dv/tb", "dv/unit")
KNOWN_FAILURES = "dv/known_failures.txt"
COMPILER_CACHE = ROOT / "build/ccache"
ERROR_LINE = re.compile(r"(\[[^]]*\] )?%Error")

# Line, branch and cover-property counts, with the testbench itself left out.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/testbench.vlt"]

VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "-Wall",
    "-Wno-fatal",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-O2",
]


def test_folders(root):
    folders = []
    for parent in TEST_ROOTS:
        base = root / parent
        if base.is_dir():
            folders += sorted(p.relative_to(root).as_posix() for p in base.iterdir() if p.is_dir())
    return folders


def read_tests(root, folder):
    path = root / folder / "tests.txt"
    tests = []
    for line in path.read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            tests.append((words[0], words[1:]))
    return tests


def read_known_failures(root):
    known = {}
    path = root / KNOWN_FAILURES
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split(maxsplit=2)
            if not words or words[0].startswith("#"):
                continue
            if len(words) < 3:
                sys.exit(f"{KNOWN_FAILURES}: needs '<folder> <test-name> <reason>': {line}")
            known[(words[0].rstrip("/"), words[1])] = words[2]
    return known


def test_seed(folder, name):
    return zlib.crc32(f"{folder} {name}".encode()) % 0x7FFFFFFF + 1


def compiler_environment(root):
    """Return the environment for Verilator's make, with its compiles going through ccache if installed."""
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment["CCACHE_DIR"] = str(COMPILER_CACHE)

        # Mutant copies sit at other paths, so paths inside the copy are hashed relative to it.
        environment["CCACHE_BASEDIR"] = str(root)
    return environment


def build(root, folder, build_dir, jobs, log_path, extra_flags=()):
    """Build one test folder; return the simulator path, or None with the log holding the reason."""
    model_dir = pathlib.Path(os.path.relpath(build_dir / folder, root))
    (root / model_dir).mkdir(parents=True, exist_ok=True)
    log_path.parent.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, *extra_flags, "-j", str(jobs),
               "-f", f"{folder}/files.f", "-Mdir", str(model_dir), "-o", "simulator"]
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                    env=compiler_environment(root))
        except FileNotFoundError as error:
            log.write(f"{error}\n")
            return None
    binary = root / model_dir / "simulator"
    if result.returncode != 0 or not binary.exists():
        return None
    return binary


def run_test(root, folder, binary, name, plusargs, timeout, log_path, extra_plusargs=()):
    """Run one test; return (status, detail) with status PASS, FAIL or TIMEOUT."""
    command = [str(binary), *plusargs, "+verilator+rand+reset+2",
               f"+verilator+seed+{test_seed(folder, name)}", *extra_plusargs]
    log_path.parent.mkdir(parents=True, exist_ok=True)
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", f"no end after {timeout} s"

    lines = log_path.read_text(errors="replace").splitlines()
    results = [line.strip() for line in lines if line.startswith("RESULT ")]
    if not results:
        return "FAIL", f"exit code {code}, no RESULT line"
    if results[-1] != f"RESULT {name} PASS":
        return "FAIL", f"exit code {code}, {results[-1]}"

    # Under a raised +verilator+error+limit a failed assertion only prints its error and the run
    # goes on, so a property without its own failure count could otherwise end in a pass.
    errors = [line.strip() for line in lines if ERROR_LINE.match(line)]
    if errors:
        return "FAIL", f"exit code {code}, {len(errors)} error lines, the first: {errors[0]}"
    if code != 0:
        return "FAIL", f"exit code {code}"
    return "PASS", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", help="run only the tests of this name")
    parser.add_argument("--dir", help="run only this test folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=600.0, help="wall-clock limit per test in seconds")
    parser.add_argument("--build", default="build")
    parser.add_argument("--coverage", metavar="FOLDER",
                        help="build with coverage into this folder and keep one data file per test")
    args = parser.parse_args()

    build_dir = ROOT / args.build
    build_flags = []
    coverage_dir = None
    if args.coverage:
        build_dir = ROOT / args.coverage
        build_flags = COVERAGE_FLAGS
        coverage_dir = build_dir / "data"
        shutil.rmtree(coverage_dir, ignore_errors=True)
    log_dir = build_dir / "logs"
    log_name = f"{args.coverage or args.build}/logs"
    known = read_known_failures(ROOT)

    # SELECTION
    folders = test_folders(ROOT)
    if args.dir:
        wanted = args.dir.rstrip("/")
        folders = [f for f in folders if wanted in (f, f.split("/", 1)[1], f.rsplit("/", 1)[1])]
    plan = {}
    broken = []
    for folder in folders:
        missing = [n for n in ("files.f", "tests.txt") if not (ROOT / folder / n).exists()]
        if missing:
            broken.append((folder, f"missing {', '.join(missing)}"))
            continue
        tests = [t for t in read_tests(ROOT, folder) if not args.test or t[0] == args.test]
        if tests:
            plan[folder] = tests
        elif not args.test:
            broken.append((folder, "tests.txt lists no test"))
    if not plan and not broken:
        print("no test matches the selection")
        print("0 passed, 0 failed")
        return 1

    # BUILD AND RUN
    lock = threading.Lock()
    outcomes = []

    def report(folder, name, status, detail, seconds):
        reason = known.get((folder, name))
        if status == "PASS" and reason:
            detail = "listed in known failures, remove it"
        elif status != "PASS" and reason:
            status, detail = "KNOWN", f"{detail}; known failure: {reason}"
        with lock:
            outcomes.append(status)
            text = f"{status:8}{folder} {name} ({seconds:.1f} s)"
            print(text + (f" {detail}" if detail else ""), flush=True)

    def build_and_run(folder, tests, runner, build_jobs):
        started = time.time()
        binary = build(ROOT, folder, build_dir, build_jobs, log_dir / folder / "build.log", build_flags)
        with lock:
            print(f"{'note':8}{folder} built in {time.time() - started:.1f} s", flush=True)
        if binary is None:
            for name, _ in tests:
                report(folder, name, "FAIL", f"build failed, see {log_name}/{folder}/build.log",
                       time.time() - started)
            return []
        return [runner.submit(run_one, folder, binary, name, plusargs) for name, plusargs in tests]

    def run_one(folder, binary, name, plusargs):
        started = time.time()
        coverage_plusargs = []
        if coverage_dir:
            data = coverage_dir / folder / f"{name}.dat"
            data.parent.mkdir(parents=True, exist_ok=True)
            coverage_plusargs = [f"+verilator+coverage+file+{data}"]
        status, detail = run_test(ROOT, folder, binary, name, plusargs, args.timeout,
                                  log_dir / folder / f"{name}.log", coverage_plusargs)

        # A passing run writes its data at the end, and a failing one ends in $fatal and writes none.
        if coverage_dir and status == "PASS" and not data.exists():
            status, detail = "FAIL", "no coverage data written"
        report(folder, name, status, detail, time.time() - started)

    for folder, reason in broken:
        report(folder, "-", "FAIL", reason, 0.0)

    jobs = max(1, args.jobs)
    builders = max(1, min(len(plan), jobs))
    build_jobs = max(1, 2 * jobs // builders)
    with concurrent.futures.ThreadPoolExecutor(jobs) as runner, \
            concurrent.futures.ThreadPoolExecutor(builders) as builder:
        builds = [builder.submit(build_and_run, folder, tests, runner, build_jobs)
                  for folder, tests in plan.items()]
        runs = [run for done in builds for run in done.result()]
        for run in runs:
            run.result()

    # SUMMARY
    passed = outcomes.count("PASS")
    known_count = outcomes.count("KNOWN")
    failed = len(outcomes) - passed - known_count
    print(f"known failures: {known_count}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not outcomes else 0


if __name__ == "__main__":
    sys.exit(main())
