#!/usr/bin/env python3
import argparse
import heapq
import itertools
import os
import pathlib
import re
import select
import shutil
import signal
import subprocess
import sys
import threading
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
TEST_ROOTS = ("dv/tb", "dv/unit")
KNOWN_FAILURES = "dv/known_failures.txt"
COMPILER_CACHE = ROOT / "build/ccache"
TIMES = "times.tsv"
SECONDS_PER_SOURCE_BYTE = 1e-3
ERROR_LINE = re.compile(r"(\[[^]]*\] )?%Error")

# Line, branch and cover-property counts, with the testbench itself left out.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/testbench.vlt"]

VERILATOR_FLAGS = [
    "--main",
    "--exe",
    "--timing",
    "--assert",
    "-Wall",
    "-Wno-fatal",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-O2",
    "--output-groups", "0",
]

# Verilator's default of -Os for the fast-path code costs about three times the compile time of -O1
# on these benches and runs no faster.
COMPILE_OPTIONS = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1"]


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


class JobServer:
    """GNU make's job server: a pipe of tokens that every build's make and every test draw from."""

    def __init__(self, count):
        self.count = count
        self.read_fd, self.write_fd = os.pipe()
        os.write(self.write_fd, b"+" * count)

    def acquire(self):
        # Make sets the pipe non-blocking, so wait until a token can be read.
        while True:
            select.select([self.read_fd], [], [])
            try:
                return os.read(self.read_fd, 1)
            except BlockingIOError:
                continue

    def release(self, token):
        os.write(self.write_fd, token)

    def environment(self, environment):
        environment = dict(environment)
        environment["MAKEFLAGS"] = f"-j{self.count} --jobserver-auth={self.read_fd},{self.write_fd}"
        return environment


def run_counted(command, **options):
    """Run a command to its end; return its exit code and the CPU seconds of it and its children."""
    process = subprocess.Popen(command, **options)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def build(root, folder, build_dir, jobs, log_path, extra_flags=(), job_server=None, usage=None):
    """Build one test folder; return the simulator path, or None with the log holding the reason.

    The caller holds one token for Verilator and make. Make draws its further compile jobs from the
    job server, or runs at most jobs of them when it is given none. The CPU seconds of the build go
    into usage when it is given."""
    model_dir = pathlib.Path(os.path.relpath(build_dir / folder, root))
    (root / model_dir).mkdir(parents=True, exist_ok=True)
    log_path.parent.mkdir(parents=True, exist_ok=True)
    top = read_top(root, folder)
    if top is None:
        log_path.write_text(f"{folder}/files.f names no --top-module\n")
        return None
    environment = compiler_environment(root)
    make = ["make", "-C", str(model_dir), "-f", f"V{top}.mk", *COMPILE_OPTIONS]
    if job_server:
        environment = job_server.environment(environment)
    else:
        make.insert(1, f"-j{jobs}")
    commands = [["verilator", *VERILATOR_FLAGS, *extra_flags, "-f", f"{folder}/files.f",
                 "-Mdir", str(model_dir), "-o", "simulator"], make]
    descriptors = (job_server.read_fd, job_server.write_fd) if job_server else ()
    cpu = 0.0
    with open(log_path, "w") as log:
        for command in commands:
            log.write(" ".join(command) + "\n")
            log.flush()
            try:
                code, seconds = run_counted(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                            env=environment, pass_fds=descriptors)
            except FileNotFoundError as error:
                log.write(f"{error}\n")
                return None
            cpu += seconds
            if usage is not None:
                usage["cpu"] = cpu
            if code != 0:
                return None
    binary = root / model_dir / "simulator"
    return binary if binary.exists() else None


def read_top(root, folder):
    words = (root / folder / "files.f").read_text().split()
    for option, value in zip(words, words[1:]):
        if option in ("--top-module", "--top"):
            return value
    return None


def run_test(root, folder, binary, name, plusargs, timeout, log_path, extra_plusargs=()):
    """Run one test; return (status, detail) with status PASS, FAIL or TIMEOUT."""
    seed = [] if any(p.startswith("+verilator+seed+") for p in plusargs) else [
        f"+verilator+seed+{test_seed(folder, name)}"]
    command = [str(binary), *plusargs, "+verilator+rand+reset+2", *seed, *extra_plusargs]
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


def source_bytes(root, filelist, seen=None):
    """Return the size of the sources that a file list names, following -f."""
    seen = set() if seen is None else seen
    total = 0
    words = (root / filelist).read_text().split()
    for index, word in enumerate(words):
        if index and words[index - 1] == "-f":
            total += source_bytes(root, word, seen)
        elif word.endswith((".sv", ".v", ".c")) and word not in seen and (root / word).exists():
            seen.add(word)
            total += (root / word).stat().st_size
    return total


def expected_seconds(build_dir, plan):
    """Return {(folder, test or "-" for the build): seconds} from the last run's times, else estimates.

    Without times a build is estimated from the size of its sources and a test as zero, so the builds
    start first, the largest first."""
    history = {}
    path = build_dir / TIMES
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split("\t")
            if len(words) == 3:
                history[(words[0], words[1])] = float(words[2])
    expected = dict(history)
    for folder in plan:
        if (folder, "-") not in expected:
            expected[(folder, "-")] = source_bytes(ROOT, f"{folder}/files.f") * SECONDS_PER_SOURCE_BYTE
    return history, expected


def write_times(build_dir, history, seconds):
    """Keep the last test times, and the longest build time, since a build that finds its objects up to
    date says nothing about a clean one."""
    times = {**history, **seconds}
    for key in seconds:
        if key[1] == "-":
            times[key] = max(seconds[key], history.get(key, 0.0))
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir / TIMES, "w") as out:
        for (folder, name), value in sorted(times.items()):
            out.write(f"{folder}\t{name}\t{value:.1f}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", help="run only the tests of this name")
    parser.add_argument("--dir", action="append", help="run only this test folder (may be repeated)")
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
    log_dir = build_dir / "logs"
    log_name = f"{args.coverage or args.build}/logs"
    known = read_known_failures(ROOT)

    # SELECTION
    folders = test_folders(ROOT)
    if args.dir:
        wanted = {name.rstrip("/") for name in args.dir}
        folders = [f for f in folders if wanted & {f, f.split("/", 1)[1], f.rsplit("/", 1)[1]}]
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

    # Old data of the selected tests goes, so a test that now fails leaves none behind.
    if coverage_dir and not args.dir and not args.test:
        shutil.rmtree(coverage_dir, ignore_errors=True)
    elif coverage_dir:
        for folder, tests in plan.items():
            for name, _ in tests:
                (coverage_dir / folder / f"{name}.dat").unlink(missing_ok=True)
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

    def build_folder(folder, tests):
        started = time.time()
        usage = {"cpu": 0.0}
        binary = build(ROOT, folder, build_dir, jobs, log_dir / folder / "build.log", build_flags, server,
                       usage)
        seconds[(folder, "-")] = time.time() - started
        with lock:
            print(f"{'note':8}{folder} built in {seconds[(folder, '-')]:.1f} s, "
                  f"{usage['cpu']:.1f} s of CPU", flush=True)
        if binary is None:
            for name, _ in tests:
                report(folder, name, "FAIL", f"build failed, see {log_name}/{folder}/build.log",
                       time.time() - started)
            return
        for name, plusargs in tests:
            queue(expected.get((folder, name), 0.0), run_one, folder, binary, name, plusargs)

    def run_one(folder, binary, name, plusargs):
        started = time.time()
        coverage_plusargs = []
        if coverage_dir:
            data = coverage_dir / folder / f"{name}.dat"
            data.parent.mkdir(parents=True, exist_ok=True)
            coverage_plusargs = [f"+verilator+coverage+file+{data}"]
        status, detail = run_test(ROOT, folder, binary, name, plusargs, args.timeout,
                                  log_dir / folder / f"{name}.log", coverage_plusargs)
        seconds[(folder, name)] = time.time() - started

        # A passing run writes its data at the end, and a failing one ends in $fatal and writes none.
        if coverage_dir and status == "PASS" and not data.exists():
            status, detail = "FAIL", "no coverage data written"
        report(folder, name, status, detail, time.time() - started)

    for folder, reason in broken:
        report(folder, "-", "FAIL", reason, 0.0)

    # SCHEDULE
    # Every build and every test holds one token of the job server, and a build's make draws its
    # further compiles from the same tokens. Of the waiting work the longest goes first, and a build
    # counts with its longest test, which can start only once the build is done.
    jobs = max(1, args.jobs)
    server = JobServer(jobs)
    history, expected = expected_seconds(build_dir, plan)
    seconds = {}
    waiting = []
    order = itertools.count()
    condition = threading.Condition()
    outstanding = 0

    def queue(priority, action, *arguments):
        nonlocal outstanding
        with condition:
            heapq.heappush(waiting, (-priority, next(order), action, arguments))
            outstanding += 1
            condition.notify_all()

    def start(action, arguments, token):
        nonlocal outstanding
        try:
            action(*arguments)
        except BaseException as error:  # a runner fault must show as a failure, never as a pass
            report(arguments[0], arguments[2] if action is run_one else "-", "FAIL",
                   f"runner error: {error!r}", 0.0)
        finally:
            server.release(token)
            with condition:
                outstanding -= 1
                condition.notify_all()

    for folder, tests in plan.items():
        longest = max(expected.get((folder, name), 0.0) for name, _ in tests)
        queue(expected[(folder, "-")] + longest, build_folder, folder, tests)
    while True:
        with condition:
            condition.wait_for(lambda: waiting or outstanding == 0)
            if not waiting:
                break
            _, _, action, arguments = heapq.heappop(waiting)
        token = server.acquire()
        threading.Thread(target=start, args=(action, arguments, token)).start()
    write_times(build_dir, history, seconds)

    # SUMMARY
    passed = outcomes.count("PASS")
    known_count = outcomes.count("KNOWN")
    failed = len(outcomes) - passed - known_count
    print(f"known failures: {known_count}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not outcomes else 0


if __name__ == "__main__":
    sys.exit(main())
