#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

FLOP_PATTERN = re.compile(r"^(sg13g2_(dfrbp|dfrbpq|sdfbbp|dllr|dlhr|dlhq|dllrq|dlhrq|sdfrbp|sdfrbpq)_|\$_(S?DFF|DFFE|SDFFC?E|ALDFF|DLATCH))")
BUFFER_PATTERN = re.compile(r"^sg13g2_buf_")
MACRO_PATTERN = re.compile(r"^RM_IHPSG13_")


class ReportError(Exception):
    pass


class Module:
    def __init__(self, name):
        self.name = name
        self.types = {}
        self.area = None
        self.submodules = {}


def parse_stat(path, generic=False):
    text = path.read_text().split("=== design hierarchy ===")[0]
    sections = re.split(r"^=== (\S+) ===$", text, flags=re.MULTILINE)
    modules = {}
    for name, body in zip(sections[1::2], sections[2::2]):
        module = Module(name)
        # Generic gates have no area, so only a mapped netlist reports one.
        area = re.search(r"^\s*Chip area for (?:top )?module '\\?(\S+)': ([0-9.]+)$", body, re.MULTILINE)
        if area:
            module.area = float(area.group(2))
        elif generic:
            module.area = 0.0
        else:
            raise ReportError(f"no chip area for module {name} in {path}")
        in_submodules = False
        for line in body.split("Chip area")[0].splitlines():
            if not line.strip():
                in_submodules = False
                continue
            if re.match(r"^\s+\d+\s+(?:\S+\s+)?submodules$", line):
                in_submodules = True
                continue
            row = re.match(r"^\s+(\d+)\s+(?:\S+\s+)?(\S+)$", line)
            if not row:
                continue
            count, kind = int(row.group(1)), row.group(2)
            if in_submodules:
                module.submodules[kind] = count
            elif kind.startswith("sg13g2_") or MACRO_PATTERN.match(kind) or (generic and kind.startswith("$_")):
                module.types[kind] = count
        modules[name] = module
    if not modules:
        raise ReportError(f"no module statistics in {path}")
    return modules


def totals(modules, name, cache):
    if name in cache:
        return cache[name]
    module = modules.get(name)
    if module is None:
        raise ReportError(f"module {name} is instantiated but has no statistics")
    result = {"cells": 0, "flops": 0, "buffers": 0, "macros": 0, "area": module.area}
    for kind, count in module.types.items():
        result["cells"] += count
        result["flops"] += count if FLOP_PATTERN.match(kind) else 0
        result["buffers"] += count if BUFFER_PATTERN.match(kind) else 0
        result["macros"] += count if MACRO_PATTERN.match(kind) else 0
    for child, count in module.submodules.items():
        child_totals = totals(modules, child, cache)
        for key in result:
            result[key] += count * child_totals[key]
    cache[name] = result
    return result


def find_top(modules):
    children = {child for module in modules.values() for child in module.submodules}
    tops = [name for name in modules if name not in children]
    if len(tops) != 1:
        raise ReportError(f"expected one top module, found {tops}")
    return tops[0]


def units_of(modules, top):
    # A wrapper with one child (mlw_tm_v16 around mlw_tm) is looked through.
    name = top
    while len(modules[name].submodules) == 1 and not modules[name].types:
        name = next(iter(modules[name].submodules))
    return name, sorted(modules[name].submodules)


def unit_label(name):
    instance = name.split("$", 1)[-1].split(".")[-1]
    module = name.split("$", 1)[0]
    return f"{module} ({instance})"


def timing(log_path):
    if not log_path.is_file():
        raise ReportError(f"no timing log {log_path}")
    sections = re.split(r"^(SETUP|HOLD) (\S+)$", log_path.read_text(), flags=re.MULTILINE)
    paths = {}
    for check, corner, body in zip(sections[1::3], sections[2::3], sections[3::3]):
        slack = re.search(rf"^worst {check.lower()} slack {corner} (\S+) ns$", body, re.MULTILINE)
        start = re.search(r"^Startpoint: (\S+)", body, re.MULTILINE)
        end = re.search(r"^Endpoint: (\S+)", body, re.MULTILINE)
        if not (slack and start and end):
            raise ReportError(f"{check.lower()} report for corner {corner} incomplete in {log_path}")
        paths[(check.lower(), corner)] = (float(slack.group(1)), start.group(1), end.group(1))
    return paths


def report_variant(folder, corners):
    stats = sorted(folder.glob("reports/*/*/base/synth_stat.txt"))
    if len(stats) != 1:
        raise ReportError(f"expected one synth_stat.txt under {folder}, found {len(stats)}")
    modules = parse_stat(stats[0])
    top = find_top(modules)
    cache = {}
    whole = totals(modules, top, cache)
    print(f"{folder.name}: {top}, {whole['cells']} cells ({whole['flops']} flops, {whole['buffers']} buffers, "
          f"{whole['macros']} macros), {whole['area'] / 1e6:.3f} mm2")

    parent, units = units_of(modules, top)
    print(f"  {'unit':52} {'cells':>8} {'flops':>7} {'buffers':>8} {'macros':>6} {'mm2':>7}")
    for unit in units:
        figures = totals(modules, unit, cache)
        print(f"  {unit_label(unit):52} {figures['cells']:8} {figures['flops']:7} {figures['buffers']:8} "
              f"{figures['macros']:6} {figures['area'] / 1e6:7.3f}")

    failed = False
    paths = timing(folder / "timing.log")
    for corner in corners:
        for check in ("setup", "hold"):
            if (check, corner) not in paths:
                raise ReportError(f"no {check} report for corner {corner} in {folder / 'timing.log'}")
            slack, start, end = paths[(check, corner)]
            print(f"  {corner:5} {check:6} worst slack {slack:8.3f} ns  {start} -> {end}")
            # Hold is repaired in the layout, so only setup is judged on the netlist.
            if check == "setup" and slack < 0:
                failed = True
    return failed


def report_gates(path):
    modules = parse_stat(path, generic=True)
    top = find_top(modules)
    cache = {}
    whole = totals(modules, top, cache)
    print(f"{path.stem}: {top}, {whole['cells']} generic gates ({whole['flops']} flops, {whole['macros']} macros)")
    parent, units = units_of(modules, top)
    print(f"  {'unit':52} {'gates':>8} {'flops':>7} {'macros':>6}")
    for unit in units:
        figures = totals(modules, unit, cache)
        print(f"  {unit_label(unit):52} {figures['cells']:8} {figures['flops']:7} {figures['macros']:6}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+", type=pathlib.Path)
    parser.add_argument("--corners", default="slow fast")
    parser.add_argument("--gates", action="store_true", help="the arguments are generic gate statistics")
    args = parser.parse_args()

    if args.gates:
        try:
            for path in args.folders:
                if not path.is_file():
                    raise ReportError(f"no gate statistics {path}")
                report_gates(path)
        except ReportError as error:
            print(f"FAIL    synth-gates: {error}")
            return 1
        print(f"PASS    synth-gates {' '.join(path.stem for path in args.folders)}")
        return 0

    failed = []
    for folder in args.folders:
        try:
            if report_variant(folder, args.corners.split()):
                print(f"FAIL    synth {folder.name}: negative setup slack")
                failed.append(folder.name)
        except ReportError as error:
            print(f"FAIL    synth {folder.name}: {error}")
            failed.append(folder.name)
    if failed:
        print(f"FAIL    synth: {' '.join(failed)} of {' '.join(folder.name for folder in args.folders)}")
        return 1
    print(f"PASS    synth {' '.join(folder.name for folder in args.folders)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
