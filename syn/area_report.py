#!/usr/bin/env python3
"""Cells, registers, macros and area of a flat synthesized netlist by unit.
Usage: area_report.py NETLIST LIBERTY... [--prefix u_swm.u_ime_copy ...]
Registers and macros keep their hierarchical names and are counted by unit and by
each prefix; gates without a name are counted as one group of their own, and so are
the registers of the netlist's own module (make unit-area on a unit's netlist)."""
import argparse
import collections
import gzip
import re


def cell_areas(paths):
    areas = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as text:
            cell = None
            for line in text:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    continue
                match = re.match(r"\s*area\s*:\s*([\d.]+)", line)
                if match and cell and cell not in areas:
                    areas[cell] = float(match.group(1))
    return areas


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("liberty", nargs="+")
    parser.add_argument("--prefix", nargs="*", default=[])
    args = parser.parse_args()
    areas = cell_areas(args.liberty)
    groups = collections.defaultdict(lambda: [0, 0, 0, 0.0, collections.Counter()])
    instance = re.compile(r"^\s*(\w+)\s+\\?(\S+)\s*\(")
    with open(args.netlist) as text:
        for line in text:
            match = instance.match(line)
            if not match or match.group(1) in ("module", "input", "output", "wire", "assign"):
                continue
            cell, name = match.groups()
            if cell not in areas:
                continue
            if name.startswith("_"):
                unit = "unnamed gates"
            elif "." in name:
                unit = name.split(".")[0]
            else:
                unit = "registers of the top"
            keys = [unit] + [p for p in args.prefix if name.startswith(p + ".") and p != unit]
            for key in keys + ["total"]:
                group = groups[key]
                group[0] += 1
                group[1] += cell.startswith("DFF") or cell.startswith("ASYNC_DFF")
                if cell.startswith("fake"):
                    group[2] += 1
                    group[4][cell] += 1
                group[3] += areas[cell]
    print(f"{'instance':32} {'cells':>9} {'registers':>9} {'macros':>6} {'area um2':>11}")
    for key in sorted(groups, key=lambda k: (k == "total", k)):
        cells, registers, macros, area, kinds = groups[key]
        detail = ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items()))
        print(f"{key:32} {cells:9d} {registers:9d} {macros:6d} {area:11.1f}  {detail}")


if __name__ == "__main__":
    main()
