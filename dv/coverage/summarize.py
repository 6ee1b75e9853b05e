#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from a merged Verilator coverage file.

Usage: summarize.py MERGED.dat EXCLUSIONS RTL.dat SUMMARY.txt
"""
import collections
import re
import shlex
import sys

GOAL = 90.0


def parse_point(line):
    key, count = line[3:].rstrip("\n").rsplit("' ", 1)
    fields = dict(item.split("\x02", 1) for item in key.split("\x01")[1:])
    return fields, int(count)


def squeeze(text):
    return re.sub(r"\s+", " ", text).strip()


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            words = shlex.split(line)
            if len(words) < 3:
                sys.exit(f"{path}:{number}: expected FILE \"SOURCE TEXT\" REASON")
            exclusions.append((words[0], squeeze(words[1]), number))
    return exclusions


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    merged, exclusion_file, rtl_dat, summary_file = sys.argv[1:5]
    exclusions = read_exclusions(exclusion_file)
    sources = {}
    used = set()
    points = collections.defaultdict(int)

    # rtl/ points that no exclusion names
    with open(merged, encoding="latin-1") as src, open(rtl_dat, "w", encoding="latin-1") as dst:
        for line in src:
            if not line.startswith("C "):
                dst.write(line)
                continue
            fields, count = parse_point(line)
            path = fields["f"]
            if not path.startswith("rtl/") or fields["t"] not in ("line", "branch"):
                continue
            if path not in sources:
                with open(path, encoding="utf-8") as handle:
                    sources[path] = handle.read().split("\n")
            text = squeeze(sources[path][int(fields["l"]) - 1])
            hits = [n for f, t, n in exclusions if f == path and t and t in text]
            if hits:
                used.update(hits)
                continue
            dst.write(line)
            # One point per source location, covered when any instance reached it
            location = (path, int(fields["l"]), fields["n"], fields["t"], fields["o"])
            points[location] += count

    # Per file, per unit and total
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = collections.defaultdict(list)
    for (path, number, _, kind, what), count in sorted(points.items()):
        offset = 0 if kind == "line" else 2
        for key in (("file", path), ("unit", unit_of(path)), ("total", "rtl")):
            totals[key][offset + 1] += 1
            totals[key][offset] += count > 0
        if count == 0:
            missed[path].append(f"{number} {kind}/{what}: {squeeze(sources[path][number - 1])}")

    def row(key):
        line_hit, line_all, branch_hit, branch_all = totals[key]
        return (f"{key[1]:36} line {percent(line_hit, line_all):6.1f}% ({line_hit}/{line_all})"
                f"  branch {percent(branch_hit, branch_all):6.1f}% ({branch_hit}/{branch_all})")

    files = sorted(k for k in totals if k[0] == "file")
    units = sorted(k for k in totals if k[0] == "unit")
    line_hit, line_all, branch_hit, branch_all = totals[("total", "rtl")]
    combined = percent(line_hit + branch_hit, line_all + branch_all)
    worst = sorted(files, key=lambda k: (percent(totals[k][0] + totals[k][2],
                                                 totals[k][1] + totals[k][3]), k[1]))

    report = ["Coverage of rtl/ (a source point is covered when any instance reached it)", ""]
    report += ["Per unit"] + [row(k) for k in units] + [""]
    report += ["Per file"] + [row(k) for k in files] + [""]
    report += ["Ten least covered files"]
    for key in worst[:10]:
        report.append(row(key))
        report += ["    " + entry for entry in missed[key[1]]]
    report.append("")
    stale = [f"{exclusion_file}:{n}" for _, _, n in exclusions if n not in used]
    if stale:
        report += ["Exclusions that matched no point: " + " ".join(stale), ""]
    report.append(row(("total", "rtl")))
    report.append(f"total {combined:.1f}% of line and branch points, goal {GOAL:.0f}%")
    with open(summary_file, "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")

    print(row(("total", "rtl")))
    print(f"total {combined:.1f}% of line and branch points, goal {GOAL:.0f}%")
    worst_part = min(percent(line_hit, line_all), percent(branch_hit, branch_all))
    sys.exit(0 if worst_part >= GOAL else 1)


if __name__ == "__main__":
    main()
