#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import sys
import threading
import time

import run_tests

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]
MAX_WAIVERS = 2

# Mutant builds take the flags and the folder layout of the coverage build, so the baseline finds
# every object of a previous make coverage in the compiler cache. Every generated file compiles on
# its own rather than in Verilator's concatenated groups, so a mutant build misses the cache only on
# the files that its fault changes.
BUILD_FLAGS = run_tests.COVERAGE_FLAGS
BUILD_FOLDER = "build/coverage"


def read_table():
    if not TABLE.exists():
        sys.exit(f"{TABLE.relative_to(ROOT)} does not exist; draw it with scripts/draw_mutants.py")
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{TABLE.relative_to(ROOT)}: expected {len(COLUMNS)} columns: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def copy_repository(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, ignore=lambda folder, names: [n for n in names if n in ("build", ".git")]
                    if pathlib.Path(folder) == ROOT else [])


def apply(copy, row):
    """Put the mutant into the copy; return the line it went to, or None when the old text is gone."""
    path = copy / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return number


def build_and_run(copy, test, jobs, timeout, binaries=None, job_server=None):
    """Return PASS, FAIL, TIMEOUT, BUILD-ERROR or NO-TEST for the test in the copy."""
    folder, name = test.split(":")
    if not (copy / folder / "tests.txt").exists():
        return "NO-TEST", f"{folder}/tests.txt does not exist"
    tests = dict(run_tests.read_tests(copy, folder))
    if name not in tests:
        return "NO-TEST", f"{name} is not in {folder}/tests.txt"
    build = copy / BUILD_FOLDER
    log = build / "logs" / folder / "build.log"
    binary = (binaries[folder] if binaries is not None
              else run_tests.build(copy, folder, build, jobs, log, BUILD_FLAGS, job_server))
    if binary is None:
        return "BUILD-ERROR", f"see {log.relative_to(ROOT)}"
    data = build / "data" / folder / f"{name}.dat"
    data.parent.mkdir(parents=True, exist_ok=True)
    return run_tests.run_test(copy, folder, binary, name, tests[name], timeout,
                              build / "logs" / folder / f"{name}.log",
                              [f"+verilator+coverage+file+{data}"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--id", help="comma-separated mutant ids to run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=600.0)
    args = parser.parse_args()

    rows = read_table()
    if args.id:
        wanted = set(args.id.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        sys.exit("no mutant selected")
    waivers = [row for row in read_table() if row["waiver"].strip()]

    work = ROOT / "build/mutants"
    work.mkdir(parents=True, exist_ok=True)
    jobs = max(1, args.jobs)
    lock = threading.Lock()

    # BASELINE
    # A mutant counts as killed only if the unchanged design passes the same test. Its builds also
    # fill the compiler cache, so a mutant build recompiles little more than the files it changes.
    baseline_copy = work / "baseline"
    copy_repository(baseline_copy)
    baseline = {}
    seconds = {}
    tests = sorted({row["test"] for row in rows if row["test"] != "-"})
    folders = sorted({test.split(":")[0] for test in tests if (baseline_copy / test.split(":")[0]).is_dir()})
    server = run_tests.JobServer(jobs)

    # Each build, test and mutant holds one token of the job server while it runs, and a build's
    # make draws its further compiles from the same tokens.
    def holding_token(action):
        def run_with_token(*arguments):
            token = server.acquire()
            try:
                return action(*arguments)
            finally:
                server.release(token)
        return run_with_token

    @holding_token
    def build_baseline(folder):
        started = time.time()
        binary = run_tests.build(baseline_copy, folder, baseline_copy / BUILD_FOLDER, jobs,
                                 baseline_copy / BUILD_FOLDER / "logs" / folder / "build.log", BUILD_FLAGS,
                                 server)
        seconds[folder] = time.time() - started
        print(f"{'note':13} baseline {folder} built in {seconds[folder]:.0f} s", flush=True)
        return binary

    @holding_token
    def run_baseline(test):
        started = time.time()
        outcome = build_and_run(baseline_copy, test, 1, args.timeout, binaries)
        seconds[test] = time.time() - started
        return outcome

    with concurrent.futures.ThreadPoolExecutor(len(folders) or 1) as pool:
        binaries = dict(zip(folders, pool.map(build_baseline, folders)))
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        outcomes = pool.map(run_baseline, tests)
        for test, outcome in zip(tests, outcomes):
            baseline[test] = outcome
            if outcome[0] != "PASS":
                print(f"baseline {test} does not pass: {outcome[0]} {outcome[1]}", flush=True)

    # MUTANTS
    results = {}

    @holding_token
    def run(row):
        started = time.time()
        if row["test"] == "-":
            status, detail = "no-test", "no test named"
        elif baseline[row["test"]][0] != "PASS":
            status, detail = "baseline-fail", f"{row['test']} fails without the mutant"
        else:
            copy = work / row["id"]
            copy_repository(copy)
            line = apply(copy, row)
            if line is None:
                status, detail = "line-gone", f"old text not found once in {row['file']}"
            else:
                outcome, detail = build_and_run(copy, row["test"], jobs, args.timeout, None, server)
                status = {"PASS": "survived", "FAIL": "killed", "TIMEOUT": "timeout",
                          "BUILD-ERROR": "build-error", "NO-TEST": "no-test"}[outcome]
                if line != int(row["line"]):
                    detail = f"now at line {line}; {detail}".rstrip("; ")
        if status == "survived" and row["waiver"].strip():
            status, detail = "waived", row["waiver"].strip()
        elif status == "killed" and row["waiver"].strip():
            detail = f"{detail}; killed, so its waiver can go".lstrip("; ")
        with lock:
            results[row["id"]] = (status, detail)
            print(f"{status:13} {row['id']} {row['file']}:{row['line']} {row['test']} "
                  f"({time.time() - started:.0f} s) {detail}".rstrip(), flush=True)

    # The slowest mutants start first, by the baseline's build and test times. Near the end, when
    # fewer mutants than jobs are left, their compiles take the tokens that are free.
    def expected_seconds(row):
        return seconds.get(row["test"].split(":")[0], 0.0) + seconds.get(row["test"], 0.0)

    order = sorted(rows, key=expected_seconds, reverse=True)
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        list(pool.map(run, order))

    # SUMMARY
    with open(work / "results.tsv", "w") as table:
        for row in rows:
            table.write("\t".join([row["id"], *results[row["id"]]]) + "\n")
    statuses = [status for status, _ in results.values()]
    counts = {s: statuses.count(s) for s in
              ("killed", "survived", "waived", "build-error", "timeout", "line-gone", "no-test", "baseline-fail")}
    print(", ".join(f"{count} {status}" for status, count in counts.items()))
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    return 0 if counts["killed"] + counts["waived"] == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
