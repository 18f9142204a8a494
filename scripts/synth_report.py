#!/usr/bin/env python3
import pathlib
import re
import sys


def fail(message):
    print(f"FAIL    {message}")
    sys.exit(1)


def cell_area(stat_path):
    text = stat_path.read_text()
    areas = re.findall(r"Chip area for module '\\?(\S+)': ([0-9.]+)", text)
    if not areas:
        fail(f"no chip area in {stat_path}")
    top, area = areas[-1]
    section = text.split(f"=== {top} ===")
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", section[-1], re.MULTILINE) if len(section) > 1 else None
    if not cells:
        fail(f"no cell count for {top} in {stat_path}")
    return top, int(cells.group(1)), float(area)


def timing(log_path):
    sections = re.split(r"^(SETUP|HOLD) (\S+)$", log_path.read_text(), flags=re.MULTILINE)
    paths = {}
    for check, corner, body in zip(sections[1::3], sections[2::3], sections[3::3]):
        slack = re.search(rf"^worst {check.lower()} slack {corner} (\S+) ns$", body, re.MULTILINE)
        start = re.search(r"^Startpoint: (\S+)", body, re.MULTILINE)
        end = re.search(r"^Endpoint: (\S+)", body, re.MULTILINE)
        if not (slack and start and end):
            fail(f"{check.lower()} report for corner {corner} incomplete in {log_path}")
        paths[(check.lower(), corner)] = (float(slack.group(1)), start.group(1), end.group(1))
    return paths


def main():
    failed = False
    for folder in map(pathlib.Path, sys.argv[1:]):
        stats = sorted(folder.glob("reports/*/*/base/synth_stat.txt"))
        if len(stats) != 1:
            fail(f"expected one synth_stat.txt under {folder}, found {len(stats)}")
        top, cells, area = cell_area(stats[0])
        print(f"{folder.resolve().name}: {top}, {cells} cells, {area / 1e6:.3f} mm2 after synthesis")

        paths = timing(folder / "timing.log")
        for corner in ("slow", "fast"):
            for check in ("setup", "hold"):
                if (check, corner) not in paths:
                    fail(f"no {check} report for corner {corner} in {folder / 'timing.log'}")
                slack, start, end = paths[(check, corner)]
                print(f"  {corner:5} {check:6} slack {slack:8.3f} ns  {start} -> {end}")
                # Hold is repaired by the layout flow, so only setup is judged on the netlist.
                if check == "setup" and slack < 0:
                    failed = True
    if failed:
        fail("negative setup slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
