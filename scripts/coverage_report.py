#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import run_tests  # noqa: E402

FIELD = "\x01"
VALUE = "\x02"

# BLOCKS
# Each block is measured on its own file lists. A file that two blocks share counts in both, from
# the tests of each block.
BLOCKS = {
    "tm": ("traffic manager", ["rtl/mlw_tm_v16.f", "rtl/mlw_tm_v8.f", "rtl/mlw_tm_small.f"]),
    "frer": ("replication engine", ["rtl/mlw_frer_v16.f"]),
    "tas": ("scheduled-traffic egress", ["rtl/mlw_tas.f"]),
}

# COVER POINTS
# The traffic manager's, with those of the APB access stage that its registers unit shares, are
# cover properties, counted by Verilator as user points. The two further
# blocks' testbenches count theirs and print them as figures at the end of every passing test.
TM_COVER_CHECKERS = ["dv/checkers/mlw_tm_cover.sv", "dv/checkers/mlw_apb_access_checker.sv"]
FRER_COVER_SOURCES = ["dv/model/mlw_frer_model_pkg.sv", "dv/tb/mlw_tb_frer.sv", "dv/tb/frer/*.sv"]
TAS_COVER_SOURCE = "dv/tb/mlw_tb_tas.sv"
FIGURE_LINE = re.compile(r"FIGURE \[[^]]*\] (.*?): (.*)$")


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


def block_files(filelists):
    """Return the RTL files that the file lists name, following -f."""
    files = set()
    pending = list(filelists)
    while pending:
        path = ROOT / pending.pop()
        if not path.exists():
            sys.exit(f"coverage: file list {path.relative_to(ROOT)} does not exist")
        for line in path.read_text().splitlines():
            words = line.split("//")[0].split()
            if len(words) == 2 and words[0] == "-f":
                pending.append(words[1])
            elif len(words) == 1 and words[0].endswith(".sv"):
                files.add(words[0])
    return files


def tm_cover_labels():
    labels = []
    for checker in TM_COVER_CHECKERS:
        text = (ROOT / checker).read_text()
        labels += re.findall(r"^\s*(\w+)\s*:\s*\n?\s*cover property", text, re.MULTILINE)
    return labels


def frer_cover_labels():
    """Return the names that the replication testbench and model pass to hit()."""
    labels = []
    for source in sorted(path for pattern in FRER_COVER_SOURCES for path in ROOT.glob(pattern)):
        text = source.read_text()
        for call in re.findall(r"\bhit\(([^;]*?)\);", text):
            labels += [name for name in re.findall(r'"(\w+)"', call) if name not in labels]
    return labels


def tas_cover_labels():
    """Return the names in the format of the scheduled-traffic testbench's cover counts figure."""
    text = (ROOT / TAS_COVER_SOURCE).read_text()
    match = re.search(r'figure\("cover counts",\s*\$sformatf\(\s*"([^"]*)"', text)
    if not match:
        return []
    return [re.sub(r"\s*%0d$", "", part.strip()) for part in match.group(1).split(",")]


def figure_counts(log, prefix):
    """Return {name: count} from the cover figures of one test log."""
    counts = {}
    if not log.exists():
        return None
    for line in log.read_text(errors="replace").splitlines():
        match = FIGURE_LINE.match(line.strip())
        if not match:
            continue
        name, value = match.groups()
        if prefix == "frer" and name.startswith("cover ") and value.strip().isdigit():
            counts[name[len("cover "):]] = int(value)
        elif prefix == "tas" and name == "cover counts":
            for part in value.split(","):
                label, _, count = part.strip().rpartition(" ")
                if count.isdigit():
                    counts[label] = int(count)
    return counts


def report_cover(kind, labels, counts, tests, table):
    """Print one line per cover point of a block; return the number that failed."""
    failed = 0
    if not labels:
        print(f"FAIL    cover {kind} (no cover points found in its sources)")
        return 1
    for label in labels:
        name = re.sub(r"[^a-z0-9]+", "_", label.lower())
        hitting = sorted(set(tests.get(label, [])))
        if label not in counts:
            print(f"FAIL    cover {kind} {name} (no data, not counted by any passing test)")
            failed += 1
        elif counts[label] == 0:
            print(f"FAIL    cover {kind} {name} (not hit)")
            failed += 1
        else:
            print(f"PASS    cover {kind} {name} ({counts[label]} hits in {len(hitting)} tests)")
        table.write(f"{kind} {name} {counts.get(label, 0)} {' '.join(hitting)}\n")
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of per-test coverage data files")
    parser.add_argument("--logs", required=True, help="folder of per-test logs")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    args = parser.parse_args()

    data_dir = ROOT / args.data
    log_dir = ROOT / args.logs
    out_dir = ROOT / args.out
    out_dir.mkdir(parents=True, exist_ok=True)
    failed = 0

    # DATA FILES
    # Every test that is not a known failure must have left its data file.
    known = run_tests.read_known_failures(ROOT)
    expected = []
    for folder in run_tests.test_folders(ROOT):
        if (ROOT / folder / "tests.txt").exists():
            expected += [(folder, name) for name, _ in run_tests.read_tests(ROOT, folder)
                         if (folder, name) not in known]
    for folder, name in expected:
        if not (data_dir / folder / f"{name}.dat").exists():
            print(f"FAIL    coverage data {folder} {name} (no data file)")
            failed += 1
    files = sorted(data_dir.rglob("*.dat")) if data_dir.is_dir() else []
    if not files:
        print(f"FAIL    coverage (no data files under {args.data})")
        return 1

    # MERGE
    # Builds, benches and parameter sets give one source point different instance paths and module
    # names (mlw_egress_port__L4), so both are dropped and a point counts as hit when any copy of it
    # was hit in any passing test of the block.
    sources = {key: block_files(filelists) for key, (_, filelists) in BLOCKS.items()}
    own = {key: files_of - set().union(*(sources[other] for other in sources if other != key))
           for key, files_of in sources.items()}
    merged = {key: collections.Counter() for key in BLOCKS}
    test_count = collections.Counter()
    user = collections.Counter()
    hits_by_test = collections.defaultdict(list)
    for path in files:
        points = read_points(path)
        test = path.relative_to(data_dir).with_suffix("").as_posix()
        named = {fields_of(key).get("f", "") for key in points}
        for block in BLOCKS:
            if named & own[block]:
                test_count[block] += 1
                merged[block].update({key: count for key, count in points.items()
                                      if fields_of(key).get("f") in sources[block]})
        for key, count in points.items():
            fields = fields_of(key)
            if fields.get("t") == "user" and fields.get("f") in TM_COVER_CHECKERS:
                user[fields.get("o")] += count
                if count:
                    hits_by_test[fields.get("o")].append(test)

    # EXCLUSIONS
    exclusions = read_exclusions(ROOT / args.exclusions)
    lines, whole_files, unmatched = excluded_lines(exclusions)
    for file, text in unmatched:
        print(f"note    exclusion matches no source line: {file} | {text or '*'}")

    # LINE AND BRANCH FIGURES
    for block, (title, _) in BLOCKS.items():
        design = collections.Counter()
        kept = collections.Counter()
        for key, count in merged[block].items():
            fields = fields_of(key)
            if fields.get("t") not in ("line", "branch"):
                continue
            design[key] = count
            if fields["f"] not in whole_files and (fields["f"], int(fields.get("l", 0))) not in lines:
                kept[key] = count
        write_points(out_dir / f"{block}_all.dat", design)
        write_points(out_dir / f"{block}.dat", kept)
        everything = summarize(out_dir / f"{block}_all.dat", out_dir / f"annotated_{block}_all")
        summary = summarize(out_dir / f"{block}.dat", out_dir / f"annotated_{block}")
        if everything:
            figures = ", ".join(f"{name} {100.0 * hit / total:.1f}%"
                                for name, (hit, total) in everything.items() if total)
            print(f"note    {title}: {test_count[block]} tests; before the {len(design) - len(kept)} "
                  f"excluded points: {figures}")
        for kind, name, target in (("line", "lines", args.line_target),
                                   ("branch", "branches", args.branch_target)):
            if not summary or not summary.get(kind, (0, 0))[1]:
                print(f"FAIL    coverage {block} {name} (no figure from verilator_coverage)")
                failed += 1
                continue
            hit, total = summary[kind]
            percent = 100.0 * hit / total
            status = "PASS" if percent >= target else "FAIL"
            failed += status == "FAIL"
            print(f"{status:8}coverage {block} {name} {percent:.1f}% ({hit} of {total}, target {target:g}%)")

    # COVER POINTS
    # The figures of the two further blocks are read from the logs of the tests that left data.
    figures = {"frer": collections.Counter(), "tas": collections.Counter()}
    figure_tests = {"frer": collections.defaultdict(list), "tas": collections.defaultdict(list)}
    for path in files:
        test = path.relative_to(data_dir).with_suffix("").as_posix()
        log = log_dir / f"{test}.log"
        for block in figures:
            counts = figure_counts(log, block)
            if counts is None:
                print(f"FAIL    coverage log {test} (no log beside its data file)")
                failed += 1
                break
            for label, count in counts.items():
                figures[block][label] += count
                if count:
                    figure_tests[block][label].append(test)
    with open(out_dir / "cover_points.txt", "w") as table:
        failed += report_cover("tm", tm_cover_labels(), user, hits_by_test, table)
        failed += report_cover("frer", frer_cover_labels(), figures["frer"], figure_tests["frer"], table)
        failed += report_cover("tas", tas_cover_labels(), figures["tas"], figure_tests["tas"], table)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
