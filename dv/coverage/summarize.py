#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from a merged Verilator coverage file, and the
cover points of the test plan from the test logs.

Usage: summarize.py MERGED.dat EXCLUSIONS RTL.dat SUMMARY.txt
                    [--logs DIR --results FILE --plan TEST_PLAN.rst]
       summarize.py --logs DIR --results FILE --plan TEST_PLAN.rst
The second form reports the cover points alone, for example of a run_tests.sh folder.
"""
import argparse
import collections
import os
import re
import shlex
import sys

GOAL = 90.0
COVER_LINE = re.compile(r"^cover: (\S+) (\d+)$")
POINT_NAME = re.compile(r"``([a-z][a-z0-9_]*)``")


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


def read_plan(path):
    """Rows of the test plan table as (cover point names, tests named beside them)."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    start = lines.index("Features and tests")
    rows = []
    for number in range(start + 2, len(lines)):
        line = lines[number]
        if number + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[number + 1]):
            break
        row = re.match(r"^\s*\* - (.*)$", line)
        cell = re.match(r"^\s+- (.*)$", line)
        if row:
            rows.append([row.group(1)])
        elif cell and rows:
            rows[-1].append(cell.group(1))
        elif rows and line.strip():
            rows[-1][-1] += " " + line.strip()
    table = []
    for row in rows[1:]:
        if len(row) < 3:
            continue
        tests = [t.split()[0] for t in re.sub(r"``[^`]*``", "", row[2]).split(",") if t.strip()]
        table.append((POINT_NAME.findall(row[1]), tests))
    return table


def plan_test_name(test):
    """top_p_single_r31 is p_single in the test plan."""
    return re.sub(r"_r?\d+$", "", re.sub(r"^top_", "", test))


def cover_report(log_dir, results_file, plan_file):
    """Report lines and whether every cover point of the test plan was hit."""
    table = read_plan(plan_file)
    plan = [name for names, _ in table for name in names]
    passed = []
    with open(results_file, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2 and words[0] == "PASS":
                passed.append(words[1])
    hits = collections.Counter()
    hit_by = collections.defaultdict(set)
    printing = 0
    printed_by = set()
    for test in passed:
        path = os.path.join(log_dir, test + ".log")
        if not os.path.exists(path):
            continue
        seen = False
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                match = COVER_LINE.match(line.strip())
                if not match:
                    continue
                seen = True
                name, count = match.group(1), int(match.group(2))
                hits[name] += count
                if count > 0:
                    hit_by[name].add(plan_test_name(test))
        printing += seen
        if seen:
            printed_by.add(plan_test_name(test))

    report = [f"Cover points of the test plan, summed over {printing} passing tests",
              f"{'point':32} {'hits':>10}  tests that hit it"]
    for name in sorted(set(plan), key=lambda n: (hits[n] > 0, n)):
        tests = sorted(hit_by[name])
        shown = " ".join(tests[:6]) + (f" and {len(tests) - 6} more" if len(tests) > 6 else "")
        report.append(f"{name:32} {hits[name]:>10}  {shown}")
    report.append("")

    # A test named in a row that ran and hit none of the row's points
    ran = {plan_test_name(test) for test in passed}
    for names, tests in table:
        idle = [t for t in tests if names and t in ran and
                not any(t in hit_by[name] for name in names)]
        if idle:
            report.append(f"Named beside {' '.join(names)} but hit none of them: {' '.join(idle)}")
    named = {t for _, tests in table for t in tests}
    unnamed = sorted(printed_by - named)
    never = sorted(set(n for n in plan if hits[n] == 0))
    unknown = sorted(n for n in hits if n not in plan)
    uncollected = sorted(n for n in plan if n not in hits)
    report.append("")
    if never:
        report.append("Never hit: " + " ".join(never))
    if uncollected:
        report.append("In the test plan but printed by no test: " + " ".join(uncollected))
    if unknown:
        report.append("Printed by the tests but missing from the test plan: " + " ".join(unknown))
    if unnamed:
        report.append("Tests named in no row of the test plan: " + " ".join(unnamed))
    verdict = f"cover points: {len(set(plan)) - len(never)} of {len(set(plan))} hit, goal all"
    report.append("")
    return report, verdict, not never and not unknown and not unnamed and len(plan) > 0


def main():
    parser = argparse.ArgumentParser()
    for name in ("merged", "exclusions", "rtl_dat", "summary"):
        parser.add_argument(name, nargs="?")
    parser.add_argument("--logs", help="folder of the test logs")
    parser.add_argument("--results", help="PASS and FAIL line per test")
    parser.add_argument("--plan", help="test plan with the cover point table")
    args = parser.parse_args()
    if args.logs and not (args.results and args.plan):
        parser.error("--logs needs --results and --plan")
    if not args.summary:
        if not args.logs:
            parser.error("give the coverage files, the logs, or both")
        cover_lines, cover_verdict, cover_ok = cover_report(args.logs, args.results, args.plan)
        print("\n".join(cover_lines + [cover_verdict]))
        sys.exit(0 if cover_ok else 1)
    merged, exclusion_file, rtl_dat, summary_file = (args.merged, args.exclusions, args.rtl_dat,
                                                     args.summary)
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
    cover_ok = True
    if args.logs:
        cover_lines, cover_verdict, cover_ok = cover_report(args.logs, args.results, args.plan)
        report += cover_lines
    report.append(row(("total", "rtl")))
    report.append(f"total {combined:.1f}% of line and branch points, goal {GOAL:.0f}%")
    if args.logs:
        report.append(cover_verdict)
    with open(summary_file, "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")

    print(row(("total", "rtl")))
    print(f"total {combined:.1f}% of line and branch points, goal {GOAL:.0f}%")
    if args.logs:
        print(cover_verdict)
    worst_part = min(percent(line_hit, line_all), percent(branch_hit, branch_all))
    sys.exit(0 if worst_part >= GOAL and cover_ok else 1)


if __name__ == "__main__":
    main()
