#!/usr/bin/env python3
"""Sequential equivalence check of two builds of the admission engine."""

import argparse
import io
import os
import re
import shutil
import subprocess
import sys
import tarfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
HARNESS = HERE / "mlw_admission_equiv.sv"
BLOCK_TOP = HERE / "mlw_tm_equiv_sim.sv"

SIZES = {
    "small": {"NUM_PORTS": 4, "NUM_CLASSES": 2, "NUM_CELLS": 32, "EXACT_VICTIM": 0},
    "v8": {"NUM_PORTS": 8, "NUM_CLASSES": 8, "NUM_CELLS": 4096, "EXACT_VICTIM": 1},
    "v16": {"NUM_PORTS": 16, "NUM_CLASSES": 8, "NUM_CELLS": 4096, "EXACT_VICTIM": 0},
}

# Files the engine needs beside its own list, package first.
SUPPORT = ["rtl/mlw_pkg.sv", "rtl/mlw_fifo.sv", "rtl/mlw_rr_arbiter.sv",
           "rtl/mlw_sram_1p.sv", "rtl/mlw_sram_2p.sv"]


def fail(message):
    print(f"FAIL    equiv ({message})")
    sys.exit(1)


def export_tree(source, target):
    """Copy rtl/ of a folder, or of a revision of this repository, to target."""
    target.mkdir(parents=True)
    path = Path(source)
    if path.is_dir():
        shutil.copytree(path / "rtl", target / "rtl")
        return str(path)
    commit = subprocess.run(["git", "-C", str(REPO), "rev-parse", "--verify", source + "^{commit}"],
                            capture_output=True, text=True)
    if commit.returncode != 0:
        fail(f"{source} is neither a folder nor a revision")
    sha = commit.stdout.strip()
    archive = subprocess.run(["git", "-C", str(REPO), "archive", sha, "rtl"], capture_output=True)
    if archive.returncode != 0:
        fail(f"git archive of {sha} failed")
    with tarfile.open(fileobj=io.BytesIO(archive.stdout)) as tar:
        tar.extractall(target)
    return sha[:12]


def plant(tree, place, old, new):
    """Replace OLD by NEW where it occurs once in FILE, or on line N of FILE:N."""
    name, _, line = place.partition(":")
    target = tree / name
    lines = target.read_text().splitlines(keepends=True) if target.is_file() else []
    chosen = [int(line) - 1] if line else range(len(lines))
    hits = [n for n in chosen if 0 <= n < len(lines) and old in lines[n]]
    if len(hits) != 1 or lines[hits[0]].count(old) != 1:
        fail(f"{old!r} is not in {place} exactly once")
    lines[hits[0]] = lines[hits[0]].replace(old, new)
    target.write_text("".join(lines))
    return f"{name} line {hits[0] + 1}"


def list_files(tree, listing):
    """Source files of a file list, with nested lists read in place."""
    path = tree / listing
    if not path.is_file():
        fail(f"no {listing} in {tree}")
    files = []
    words = [word for line in path.read_text().splitlines()
             for word in line.split("//")[0].split()]
    while words:
        word = words.pop(0)
        if word == "-f":
            files += list_files(tree, words.pop(0))
        elif word.startswith("+incdir+"):
            continue
        elif word.startswith(("-", "+")):
            fail(f"option {word} in {listing} is not handled")
        else:
            files.append(word)
    return files


def prefixed_sources(tree, prefix, out, block=False):
    """Write the engine's (or the block's) files with every mlw_ name prefixed."""
    if block:
        names = list_files(tree, "rtl/mlw_tm_small.f")
    else:
        names = SUPPORT + [name for name in list_files(tree, "rtl/mlw_admission.f")
                           if name not in SUPPORT]
    out.mkdir(parents=True, exist_ok=True)
    written = []
    for name in dict.fromkeys(names):
        source = tree / name
        if not source.is_file():
            fail(f"{name} missing in {tree}")
        text = re.sub(r"\bmlw_", prefix + "mlw_", source.read_text())
        target = out / (prefix + Path(name).name)
        target.write_text(text)
        written.append(target)
    return written


def write_sby(path, files, params, mode, depth, engine, free_init, timeout):
    sources = [f.name for f in files] + [HARNESS.name]
    generics = " ".join(f"-G {key}={value}" for key, value in params.items())
    lines = [
        "[options]",
        f"mode {mode}",
        f"depth {depth}",
        f"timeout {timeout}",
        "",
        "[engines]",
        engine,
        "",
        "[script]",
        f"read_slang --top mlw_admission_equiv {generics} --ignore-initial {' '.join(sources)}",
        "prep -top mlw_admission_equiv",
        "setundef -undriven -anyseq",
    ]
    if not free_init:
        lines.append("setundef -init -zero")
    lines += ["", "[files]"] + [str(f) for f in files] + [str(HARNESS)]
    path.write_text("\n".join(lines) + "\n")


def run_sby(work, name, files, args, mode, depth, engine):
    sby = work / f"{name}.sby"
    write_sby(sby, files, SIZES[args.size], mode, depth, engine, args.free_init, args.timeout)
    try:
        run = subprocess.run(["sby", "-f", "-d", str(work / name), str(sby)],
                             capture_output=True, text=True, timeout=args.timeout + 600)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", []
    (work / f"{name}.log").write_text(run.stdout + run.stderr)
    status_file = work / name / "status"
    status = status_file.read_text().split()[0] if status_file.is_file() else "ERROR"
    if run.returncode != 0 and status == "PASS":
        status = "ERROR"
    return status, [line for line in run.stdout.splitlines() if "summary:" in line]


def failed_outputs(summary):
    """Name the compared outputs of the failed assertions from their harness lines."""
    harness = HARNESS.read_text().splitlines()
    names = []
    for line in summary:
        found = re.search(r"failed assertion .* at mlw_admission_equiv\.sv:(\d+)\..* step (\d+)", line)
        if found:
            text = harness[int(found.group(1)) - 1].strip()
            names.append(f"{text} at step {found.group(2)}")
    return names


def dprove(work, name, timeout):
    """Run ABC's sequential equivalence engine on the model that sby wrote."""
    model = work / name / "model" / "design_aiger.aig"
    if not model.is_file():
        return "ERROR"
    command = f"read_aiger {model}; fold; strash; print_stats; dprove -v"
    try:
        run = subprocess.run(["yosys-abc", "-c", command], capture_output=True, text=True,
                             timeout=timeout, cwd=work)
    except subprocess.TimeoutExpired:
        (work / "dprove.log").write_text(f"timeout after {timeout} s\n")
        return "TIMEOUT"
    (work / "dprove.log").write_text(run.stdout + run.stderr)
    if run.returncode == 0 and "Networks are equivalent." in run.stdout:
        return "PASS"
    if "NOT EQUIVALENT" in run.stdout:
        return "FAIL"
    return "UNKNOWN"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ref", default="9c599b6", help="revision or folder of the reference build")
    parser.add_argument("--rev", help="revision or folder of the changed build (default: --ref)")
    parser.add_argument("--size", choices=sorted(SIZES), default="small")
    parser.add_argument("--depth", type=int, default=20, help="bounded depth when not proved")
    parser.add_argument("--block-sim", type=int, default=0, metavar="SEEDS",
                        help="run two whole blocks on random traffic on seeds 1 to SEEDS")
    parser.add_argument("--cycles", type=int, default=200000, help="cycles of each seed")
    parser.add_argument("--cover", action="store_true", help="reach the covers instead")
    parser.add_argument("--free-init", action="store_true",
                        help="start flops without a reset from free values, not from zero")
    parser.add_argument("--prove-timeout", type=int, default=1800, help="seconds for dprove")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds for each sby run")
    parser.add_argument("--plant", nargs=3, metavar=("FILE", "OLD", "NEW"),
                        help="replace OLD by NEW in FILE[:LINE] of the changed build's copy")
    parser.add_argument("--work", help="work folder (default build/equiv/<size>-<rev>)")
    args = parser.parse_args()
    os.environ["TMPDIR"] = "/tmp"
    rev = args.rev or args.ref

    tag = re.sub(r"[^A-Za-z0-9_.-]", "_", Path(rev).name if Path(rev).is_dir() else rev)
    work = Path(args.work) if args.work else REPO / "build" / "equiv" / f"{args.size}-{tag}"
    work = work.resolve()
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    ref_name = export_tree(args.ref, work / "ref_tree")
    rev_name = export_tree(rev, work / "rev_tree")
    if args.plant:
        rev_name += " with " + plant(work / "rev_tree", *args.plant) + " changed"
    block = args.block_sim > 0
    files = (prefixed_sources(work / "ref_tree", "ref_", work / "src", block)
             + prefixed_sources(work / "rev_tree", "rev_", work / "src", block))
    what = f"{args.size}, {ref_name} against {rev_name}"
    if args.free_init:
        what += ", free initial values"

    # Covers only
    if args.cover:
        status, summary = run_sby(work, "cover", files, args, "cover", args.depth, "smtbmc yices")
        if status == "PASS":
            print(f"PASS    equiv cover ({what}: every cover reached within {args.depth} cycles)")
            return 0
        for line in summary:
            print(line)
        fail(f"cover {status}, {what}, see {work}/cover.log")

    # Random traffic in simulation
    if block:
        return simulate(work, files, args, what, [BLOCK_TOP], "mlw_tm_equiv_sim", args.block_sim)

    # Model, and the reset cycle
    status, summary = run_sby(work, "model", files, args, "bmc", 1, "abc bmc3")
    if status != "PASS":
        return report_difference(work, "model", status, summary, what, 1)

    # Unbounded proof
    proof = dprove(work, "model", args.prove_timeout)
    if proof == "PASS":
        print(f"PASS    equiv ({what}: outputs equal in every cycle, unbounded, dprove)")
        return 0

    # Bounded check, and the trace of a difference
    status, summary = run_sby(work, "bmc", files, args, "bmc", args.depth, "abc bmc3")
    note = f"dprove {proof}"
    if status == "PASS" and proof != "FAIL":
        print(f"PASS    equiv ({what}: outputs equal in every cycle to depth {args.depth}, "
              f"bounded; {note})")
        return 0
    return report_difference(work, "bmc", status, summary, f"{what}, {note}", args.depth)


def frames_checked(work, name):
    """Frames that bmc3 finished, from its progress lines."""
    log = work / name / "logfile.txt"
    frames = re.findall(r"engine_\d+: +(\d+) \+ :", log.read_text()) if log.is_file() else []
    return int(frames[-1]) + 1 if frames else 0


def simulate(work, files, args, what, tops, top, seeds):
    """Build a random-traffic top in Verilator and run each seed."""
    params = [f"-G{key}={value}" for key, value in SIZES[args.size].items()]
    build = subprocess.run(
        ["verilator", "--binary", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2",
         "-j", "2", "--top-module", top, "--Mdir", str(work / "sim"),
         *params, *map(str, files), *map(str, tops)],
        capture_output=True, text=True)
    (work / "sim_build.log").write_text(build.stdout + build.stderr)
    if build.returncode != 0:
        fail(f"simulation build failed, see {work}/sim_build.log")
    binary = work / "sim" / f"V{top}"
    failed = []
    for seed in range(1, seeds + 1):
        try:
            run = subprocess.run([str(binary), f"+seed={seed}", f"+cycles={args.cycles}"],
                                 capture_output=True, text=True, timeout=args.timeout)
            output = run.stdout + run.stderr
            code = run.returncode
        except subprocess.TimeoutExpired:
            output, code = "timeout\n", 1
        (work / f"sim_seed{seed}.log").write_text(output)
        result = [line for line in output.splitlines() if line.startswith("RESULT")]
        if code != 0 or not result or "PASS" not in result[0]:
            first = next((line for line in output.splitlines() if "Assertion failed" in line
                          or "%Error" in line or line.startswith("DIFF")), "no RESULT line")
            print(f"        seed {seed}: {first.strip()}")
            failed.append(seed)
        else:
            print(f"        {result[0]}")
    if failed:
        fail(f"simulation, {what}, seeds {failed} differ, see {work}/sim_seed<n>.log")
    print(f"PASS    equiv sim ({what}, {top}: {seeds} seeds of {args.cycles} cycles, outputs equal)")
    return 0


def report_difference(work, name, status, summary, what, depth):
    if status != "FAIL":
        print(f"        no difference in the first {frames_checked(work, name)} cycles "
              f"(bounded, not finished)")
    for line in failed_outputs(summary):
        print(f"        differs: {line}")
    traces = sorted((work / name).glob("engine_*/trace.vcd"))
    if traces:
        print(f"        trace: {traces[0]}")
    fail(f"bmc depth {depth} {status}, {what}, see {work}/{name}.log")


if __name__ == "__main__":
    sys.exit(main())
