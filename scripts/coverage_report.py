#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
COVER_CHECKERS = ["dv/checkers/mlw_tm_cover.sv", "dv/checkers/mlw_apb_access_checker.sv"]
FIELD = "\x01"
VALUE = "\x02"


def read_points(path):
    """Return {key without hierarchy: count} for one Verilator coverage data file."""
    points = collections.Counter()
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = []
        for field in match.group(1).split(FIELD):
            if field.startswith("page" + VALUE):
                field = field.split("__")[0]
            if field and not field.startswith("h" + VALUE):
                fields.append(field)
        points[FIELD + FIELD.join(fields)] += int(match.group(2))
    return points


def fields_of(key):
    return dict(f.split(VALUE, 1) for f in key.split(FIELD) if VALUE in f)


def read_exclusions(path):
    """Return [(file, source line or None for the whole file, reason)]."""
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [p.strip() for p in line.split("|")]
        if len(parts) != 3 or not all(parts):
            sys.exit(f"{path.name}:{number}: needs 'file | source line or * | reason'")
        exclusions.append((parts[0], None if parts[1] == "*" else parts[1], parts[2]))
    return exclusions


def excluded_lines(exclusions):
    """Return ({(file, line number)}, whole files, [exclusion that matched nothing])."""
    lines = set()
    files = set()
    unmatched = []
    for file, text, _ in exclusions:
        source = ROOT / file
        if not source.exists():
            unmatched.append((file, text))
            continue
        if text is None:
            files.add(file)
            continue
        source_lines = [line.strip() for line in source.read_text().splitlines()]
        numbers = [n for n, line in enumerate(source_lines, 1) if line == text]
        if not numbers:
            unmatched.append((file, text))
        for number in numbers:
            last = number
            if text.startswith("function "):
                ends = [n for n in range(number, len(source_lines) + 1)
                        if source_lines[n - 1].startswith("endfunction")]
                last = ends[0] if ends else number
            lines.update((file, n) for n in range(number, last + 1))
    return lines, files, unmatched


def write_points(path, points):
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for key, count in sorted(points.items()):
            out.write(f"C '{key}' {count}\n")


def summarize(data, annotated):
    """Return {line or branch: (hit, total)} from verilator_coverage, or None when it cannot run."""
    command = ["verilator_coverage", "--annotate-all", "--annotate", str(annotated), str(data)]
    try:
        result = subprocess.run(command, capture_output=True, text=True)
    except FileNotFoundError:
        return None
    if result.returncode != 0:
        return None
    summary = {}
    for line in result.stdout.splitlines():
        match = re.match(r"\s*(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\)", line)
        if match:
            summary[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return summary


def cover_labels(checker):
    text = (ROOT / checker).read_text()
    return re.findall(r"^\s*(\w+)\s*:\s*\n?\s*cover property", text, re.MULTILINE)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of per-test coverage data files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    args = parser.parse_args()

    data_dir = ROOT / args.data
    out_dir = ROOT / args.out
    out_dir.mkdir(parents=True, exist_ok=True)
    files = sorted(data_dir.rglob("*.dat")) if data_dir.is_dir() else []
    if not files:
        print(f"FAIL    coverage (no data files under {args.data})")
        return 1

    # MERGE
    # Builds, benches and parameter sets give one source point different instance paths and module
    # names (mlw_egress_port__L4), so both are dropped and a point counts as hit when any copy of it
    # was hit in any passing test.
    merged = collections.Counter()
    hits_by_test = collections.defaultdict(list)
    for path in files:
        points = read_points(path)
        merged.update(points)
        test = path.relative_to(data_dir).with_suffix("").as_posix()
        for key, count in points.items():
            fields = fields_of(key)
            if fields.get("t") == "user" and count:
                hits_by_test[fields.get("o")].append(test)

    # EXCLUSIONS
    exclusions = read_exclusions(ROOT / args.exclusions)
    lines, whole_files, unmatched = excluded_lines(exclusions)
    design = collections.Counter()
    kept = collections.Counter()
    for key, count in merged.items():
        fields = fields_of(key)
        if fields.get("t") not in ("line", "branch") or not fields.get("f", "").startswith("rtl/"):
            continue
        design[key] = count
        if fields["f"] not in whole_files and (fields["f"], int(fields.get("l", 0))) not in lines:
            kept[key] = count
    for file, text in unmatched:
        print(f"note    exclusion matches no source line: {file} | {text or '*'}")

    # LINE AND BRANCH FIGURES
    write_points(out_dir / "rtl_all.dat", design)
    write_points(out_dir / "rtl.dat", kept)
    everything = summarize(out_dir / "rtl_all.dat", out_dir / "annotated_all")
    summary = summarize(out_dir / "rtl.dat", out_dir / "annotated")
    if everything:
        figures = ", ".join(f"{name} {100.0 * hit / total:.1f}%" for name, (hit, total) in everything.items() if total)
        print(f"note    {len(files)} tests; before the {len(design) - len(kept)} points excluded by "
              f"{len(exclusions)} entries of {args.exclusions}: {figures}")
    failed = 0
    for kind, name, target in (("line", "lines", args.line_target), ("branch", "branches", args.branch_target)):
        if not summary or not summary.get(kind, (0, 0))[1]:
            print(f"FAIL    coverage {name} (no figure from verilator_coverage)")
            failed += 1
            continue
        hit, total = summary[kind]
        percent = 100.0 * hit / total
        status = "PASS" if percent >= target else "FAIL"
        failed += status == "FAIL"
        print(f"{status:8}coverage {name} {percent:.1f}% ({hit} of {total}, target {target:g}%)")

    # COVER POINTS
    user = collections.Counter()
    for key, count in merged.items():
        fields = fields_of(key)
        if fields.get("t") == "user" and fields.get("f") in COVER_CHECKERS:
            user[fields.get("o")] += count
    labels = []
    for checker in COVER_CHECKERS:
        found = cover_labels(checker) if (ROOT / checker).exists() else []
        if not found:
            print(f"FAIL    cover (no cover points found in {checker})")
            failed += 1
        labels += found
    with open(out_dir / "cover_points.txt", "w") as table:
        for label in labels:
            tests = sorted(set(hits_by_test.get(label, [])))
            if label not in user:
                print(f"FAIL    cover {label} (no data, the checker was not built in)")
                failed += 1
            elif user[label] == 0:
                print(f"FAIL    cover {label} (not hit)")
                failed += 1
            else:
                print(f"PASS    cover {label} ({user[label]} hits in {len(tests)} tests)")
            table.write(f"{label} {user.get(label, 0)} {' '.join(tests)}\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
