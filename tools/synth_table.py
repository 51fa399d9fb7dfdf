#!/usr/bin/env python3
import re
import sys
from collections import Counter

REGISTER = re.compile(r"^(DFF|SDF|DHL|DLL|ASYNC_DFF)")
MACRO = re.compile(r"^fake(ram|regfile)")


def parse(path):
    modules = {}
    name = None
    for line in open(path):
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1)
            modules[name] = {"cells": 0, "registers": 0, "area": 0.0, "macros": 0,
                             "children": Counter()}
            continue
        if name is None or name == "design hierarchy":
            continue
        cell = re.match(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", line)
        child = re.match(r"^\s+(\d+)\s+-\s+(\S+)$", line)
        if cell and cell.group(3) != "cells":
            count, area, kind = int(cell.group(1)), float(cell.group(2)), cell.group(3)
            entry = modules[name]
            if MACRO.match(kind):
                entry["macros"] += count
                continue
            entry["cells"] += count
            entry["area"] += area
            if REGISTER.match(kind):
                entry["registers"] += count
        elif child and child.group(2) not in ("ports", "port", "submodules"):
            modules[name]["children"][child.group(2)] += int(child.group(1))
    return modules


def total(modules, name):
    entry = modules.get(name)
    if entry is None:
        sys.exit(f"synth_table: module {name} is listed as a submodule but has no section")
    sums = {key: entry[key] for key in ("cells", "registers", "area", "macros")}
    for child, count in entry["children"].items():
        below = total(modules, child)
        for key in sums:
            sums[key] += count * below[key]
    return sums


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: synth_table.py CELLS_REPORT TOP")
    modules = parse(sys.argv[1])
    top = sys.argv[2]
    if top not in modules:
        sys.exit(f"synth_table: no section for {top}")

    rows = [(child, total(modules, child)) for child in sorted(modules[top]["children"])]
    rows.sort(key=lambda row: -row[1]["area"])
    rows.append((f"{top} (whole)", total(modules, top)))

    header = ("Unit", "Cells", "Registers", "Area (um2)", "Macros")
    table = [header] + [(re.sub(r"__\w+$", "", name), f"{sums['cells']:,}",
                         f"{sums['registers']:,}", f"{sums['area']:,.0f}", f"{sums['macros']}")
                        for name, sums in rows]
    widths = [max(len(row[column]) for row in table) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    for index, row in enumerate(table):
        print("  ".join(value.ljust(width) for value, width in zip(row, widths)).rstrip())
        if index == 0 or index == len(table) - 2:
            print(rule)
    print(rule)


if __name__ == "__main__":
    main()
