#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys


class ReportError(Exception):
    pass


def only(folder, pattern):
    found = sorted(folder.glob(pattern))
    if len(found) != 1:
        raise ReportError(f"expected one {pattern} under {folder}, found {len(found)}")
    return found[0]


def search(pattern, text, source):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no match for '{pattern}' in {source}")
    return match


def route_violations(folder):
    # The router writes its report even when it is clean, so a missing file means no routing.
    report = only(folder, "reports/*/*/base/5_route_drc.rpt")
    violations = len(re.findall(r"^\s*violation type:", report.read_text(), re.MULTILINE))
    log = only(folder, "logs/*/*/base/5_2_route.log")
    final = re.findall(r"Total number of violations = (\d+)|Number of violations = (\d+)", log.read_text())
    if not final:
        raise ReportError(f"no violation count in {log}")
    counted = int(next(value for value in final[-1] if value))
    if counted != violations:
        raise ReportError(f"{log} counts {counted} violations, {report} lists {violations}")
    return violations


def report_variant(folder, corners):
    log = folder / "timing.log"
    if not log.is_file():
        raise ReportError(f"no layout timing log {log}")
    text = log.read_text()
    cells = int(search(r"^logic cells (\d+)$", text, log).group(1))
    macros = int(search(r"^macros (\d+)$", text, log).group(1))
    area = search(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$", text, log)
    unrouted = int(search(r"^ROUTING\nunrouted nets (\d+)$", text, log).group(1))
    violations = route_violations(folder)
    constraints = search(r"^CONSTRAINTS\nconstraint check (clean|failed)$", text, log).group(1)
    print(f"{folder.name}: {cells} cells, {macros} macros, {float(area.group(1)) / 1e6:.3f} mm2, "
          f"{area.group(2)}% utilization, {unrouted} unrouted nets, {violations} router DRC violations, "
          f"constraint check {constraints}")

    failed = violations > 0 or unrouted > 0 or constraints != "clean"
    sections = re.split(r"^(SETUP|HOLD) (\S+)$", text, flags=re.MULTILINE)
    slacks = {}
    for check, corner, body in zip(sections[1::3], sections[2::3], sections[3::3]):
        slack = search(rf"^worst {check.lower()} slack {corner} (\S+) ns$", body, log)
        slacks[(check.lower(), corner)] = float(slack.group(1))
    for corner in corners:
        for check in ("setup", "hold"):
            if (check, corner) not in slacks:
                raise ReportError(f"no {check} report for corner {corner} in {log}")
            slack = slacks[(check, corner)]
            print(f"  {corner:5} {check:6} worst slack {slack:8.3f} ns")
            failed = failed or slack < 0
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+", type=pathlib.Path)
    parser.add_argument("--corners", default="slow fast")
    args = parser.parse_args()

    failed = []
    for folder in args.folders:
        try:
            if report_variant(folder, args.corners.split()):
                print(f"FAIL    pnr {folder.name}: unrouted nets, DRC violations, unconstrained paths or negative slack")
                failed.append(folder.name)
        except ReportError as error:
            print(f"FAIL    pnr {folder.name}: {error}")
            failed.append(folder.name)
    if failed:
        print(f"FAIL    pnr: {' '.join(failed)} of {' '.join(folder.name for folder in args.folders)}")
        return 1
    print(f"PASS    pnr {' '.join(folder.name for folder in args.folders)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
