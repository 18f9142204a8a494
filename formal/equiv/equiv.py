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


def prefixed_sources(tree, prefix, out):
    """Write the engine's files with every mlw_ name prefixed, and return their paths."""
    listing = tree / "rtl" / "mlw_admission.f"
    if not listing.is_file():
        fail(f"no rtl/mlw_admission.f in {tree}")
    names = [line.split("//")[0].strip() for line in listing.read_text().splitlines()]
    names = [name for name in names if name]
    for name in names:
        if name.startswith(("-", "+")):
            fail(f"option {name} in {listing} is not handled")
    files = SUPPORT + [name for name in names if name not in SUPPORT]
    out.mkdir(parents=True, exist_ok=True)
    written = []
    for name in files:
        source = tree / name
        if not source.is_file():
            fail(f"{name} missing in {tree}")
        text = re.sub(r"\bmlw_", prefix + "mlw_", source.read_text())
        target = out / (prefix + Path(name).name)
        target.write_text(text)
        written.append(target)
    return written


def write_sby(path, files, params, mode, depth, engine, free_init):
    sources = [f.name for f in files] + [HARNESS.name]
    generics = " ".join(f"-G {key}={value}" for key, value in params.items())
    lines = [
        "[options]",
        f"mode {mode}",
        f"depth {depth}",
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
    write_sby(sby, files, SIZES[args.size], mode, depth, engine, args.free_init)
    try:
        run = subprocess.run(["sby", "-f", "-d", str(work / name), str(sby)],
                             capture_output=True, text=True, timeout=args.timeout)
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
    parser.add_argument("--quick-depth", type=int, default=8, help="depth of the first bounded run")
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
    files = (prefixed_sources(work / "ref_tree", "ref_", work / "src")
             + prefixed_sources(work / "rev_tree", "rev_", work / "src"))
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

    # A short bounded run catches a shallow difference before the proof
    quick = min(args.depth, args.quick_depth)
    status, summary = run_sby(work, "quick", files, args, "bmc", quick, "abc bmc3")
    if status != "PASS":
        return report_difference(work, "quick", status, summary, what, quick)

    # Unbounded proof
    proof = dprove(work, "quick", args.prove_timeout)
    if proof == "PASS":
        print(f"PASS    equiv ({what}: outputs equal in every cycle, unbounded, dprove)")
        return 0

    # Bounded check to the full depth, and the trace of a difference
    status, summary = run_sby(work, "bmc", files, args, "bmc", args.depth, "abc bmc3")
    note = f"dprove {proof}"
    if status == "PASS" and proof != "FAIL":
        print(f"PASS    equiv ({what}: outputs equal in every cycle to depth {args.depth}, "
              f"bounded; {note})")
        return 0
    return report_difference(work, "bmc", status, summary, f"{what}, {note}", args.depth)


def report_difference(work, name, status, summary, what, depth):
    for line in failed_outputs(summary):
        print(f"        differs: {line}")
    traces = sorted((work / name).glob("engine_*/trace.vcd"))
    if traces:
        print(f"        trace: {traces[0]}")
    fail(f"bmc depth {depth} {status}, {what}, see {work}/{name}.log")


if __name__ == "__main__":
    sys.exit(main())
