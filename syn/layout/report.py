#!/usr/bin/env python3
"""Table of the routed units from the flow's own reports and logs.

Usage: report.py UNIT_DIR [UNIT_DIR ...]   (each UNIT_DIR is build/pnr/UNIT)

Exits 1 if a file is missing, a line is not understood or a figure is absent.
"""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace").splitlines()


def cell_usage(lines, path):
    # Cell type report of the final report log
    try:
        start = next(i for i, line in enumerate(lines) if line.startswith("Cell type report:"))
    except StopIteration:
        raise ReportError(f"no cell type report in {path}")
    counts = {}
    for line in lines[start + 1:]:
        match = re.fullmatch(r"\s+(\S.*?)\s+(\d+)\s+([\d.]+)", line)
        if not match:
            break
        counts[match.group(1)] = int(match.group(2))
    if "Total" not in counts:
        raise ReportError(f"cell type report without a total in {path}")
    physical = counts.get("Fill cell", 0) + counts.get("Tap cell", 0)
    macros = counts.get("Macro", 0)
    return counts["Total"] - physical - macros, macros


def design_area(lines, path):
    areas = [float(m.group(1)) for line in lines
             if (m := re.match(r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.", line))]
    if not areas:
        raise ReportError(f"no design area in {path}")
    return areas[-1]


def route_violations(lines, path):
    counts = [int(m.group(1)) for line in lines
              if (m := re.search(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.", line))]
    if not counts:
        raise ReportError(f"no violation count in {path}")
    return counts[-1]


def flow_effort(log_dir):
    # Peak memory and wall time of every flow step, from the step logs' last lines
    peak_kb = 0
    seconds = 0.0
    steps = 0
    for log in sorted(log_dir.glob("*.log")):
        for line in read(log):
            match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", line)
            if match:
                hours, minutes, secs, peak = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak_kb = max(peak_kb, int(peak))
                steps += 1
    if steps == 0:
        raise ReportError(f"no step times in {log_dir}")
    route = log_dir / "5_2_route.log"
    if not any("Peak memory" in line for line in read(route)):
        raise ReportError(f"no peak memory in {route}")
    return peak_kb / 1024 / 1024, seconds / 60


def signoff(lines, path):
    figures = {}
    timing = {}
    for line in lines:
        words = line.split()
        if not words:
            continue
        if words[0] == "corner" and len(words) == 10:
            keys = words[2::2]
            if keys != ["setup_ws", "setup_tns", "hold_ws", "hold_tns"]:
                raise ReportError(f"unparsed line in {path}: {line}")
            timing[words[1]] = [float(value) for value in words[3::2]]
        elif words[0] == "cells" and len(words) == 4 and words[2] == "macros":
            figures["cells"] = int(words[1])
            figures["macros"] = int(words[3])
        elif words[0] in ("unrouted_nets", "wiring_faults") and len(words) == 2:
            figures[words[0]] = int(words[1])
        else:
            raise ReportError(f"unparsed line in {path}: {line}")
    for corner in CORNERS:
        if corner not in timing:
            raise ReportError(f"no timing of corner {corner} in {path}")
    for key in ("cells", "macros", "unrouted_nets", "wiring_faults"):
        if key not in figures:
            raise ReportError(f"no {key} in {path}")
    return timing, figures


def unit_row(unit_dir):
    unit_dir = Path(unit_dir)
    unit = unit_dir.name
    base = f"asap7/{unit}/base"
    flow = unit_dir / "flow"
    report_log = flow / "logs" / base / "6_report.log"
    route_log = flow / "logs" / base / "5_2_route.log"
    signoff_report = flow / "reports" / base / "6_unit_signoff.rpt"
    drc_report = flow / "reports" / base / "5_route_drc.rpt"
    listed = sum(1 for line in read(drc_report) if line.startswith("violation type:"))
    log_lines = read(report_log)
    cells, macros = cell_usage(log_lines, report_log)
    area = design_area(log_lines, report_log)
    violations = route_violations(read(route_log), route_log)
    if listed != violations:
        raise ReportError(f"{unit}: {violations} violations in {route_log}, {listed} in {drc_report}")
    timing, figures = signoff(read(signoff_report), signoff_report)
    if figures["macros"] != macros:
        raise ReportError(f"{unit}: {macros} macros in the cell report, {figures['macros']} in the design")
    peak_gb, minutes = flow_effort(flow / "logs" / base)
    row = {"unit": unit, "cells": cells, "macros": macros, "area": area,
           "drc": violations, "unrouted": figures["unrouted_nets"] + figures["wiring_faults"],
           "peak_gb": peak_gb, "minutes": minutes}
    for corner in CORNERS:
        for key, value in zip(("setup_ws", "setup_tns", "hold_ws", "hold_tns"), timing[corner]):
            row[f"{corner}_{key}"] = value
    return row


def passed(row):
    slacks = [row[f"{corner}_{kind}_ws"] for corner in CORNERS for kind in ("setup", "hold")]
    return row["drc"] == 0 and row["unrouted"] == 0 and min(slacks) >= 0.0


def main(argv):
    if len(argv) < 2:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    columns = ["unit", "cells", "macros", "area um2"]
    for corner in CORNERS:
        columns += [f"{corner} setup WNS", f"{corner} setup TNS", f"{corner} hold WNS", f"{corner} hold TNS"]
    columns += ["DRC", "unrouted", "peak GB", "minutes", "result"]
    rows = []
    failed = False
    for unit_dir in argv[1:]:
        try:
            rows.append(unit_row(unit_dir))
        except ReportError as error:
            print(f"report.py: {error}", file=sys.stderr)
            failed = True
    print(" | ".join(columns))
    for row in rows:
        cells = [row["unit"], str(row["cells"]), str(row["macros"]), f"{row['area']:.0f}"]
        for corner in CORNERS:
            cells += [f"{row[f'{corner}_{key}']:.1f}" for key in ("setup_ws", "setup_tns", "hold_ws", "hold_tns")]
        ok = passed(row)
        failed = failed or not ok
        cells += [str(row["drc"]), str(row["unrouted"]), f"{row['peak_gb']:.1f}", f"{row['minutes']:.0f}",
                  "met" if ok else "FAILED"]
        print(" | ".join(cells))
    print("Slacks in ps at 2080 ps; WC is the slow corner, BC the fast one. Peak GB is the largest")
    print("resident size of any flow step, minutes the sum of their wall times.")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
