#!/usr/bin/env python3
"""Per-landing test list from a full coverage run, and the check that it still
reaches what the full list reaches.

Usage: select_tests.py COVERAGE_DIR --output LIST [--always NAME...] [--header TEXT]
       select_tests.py COVERAGE_DIR --check LIST

COVERAGE_DIR is a run of run_coverage.sh with COVERAGE_ALL=1. The rule of the list
is in the test plan (Running the suite).
"""
import argparse
import collections
import os
import re
import sys

from summarize import COVER_LINE, parse_point

FULL_LIST = "dv/tests.list"
REVIEW = "doc/design_review.rst"
# Performance and range runs go to make regress, whatever the review names
MEASUREMENT = re.compile(r"^top_(perf|range)_|_32_")
SHORT_SECONDS = 60


def read_list(path):
    """Test lines by name, in the order of the file."""
    tests = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip()
            if line and not line.lstrip().startswith("#"):
                tests[line.split()[0]] = line
    return tests


def read_points(path):
    """Points of rtl/ named by one data file, and those of them that were hit. A point
    is a source location, as summarize.py counts it: any instance reaching it hits it."""
    named, hit = set(), set()
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C "):
                continue
            fields, count = parse_point(line)
            if not fields.get("f", "").startswith("rtl/") or fields.get("t") not in ("line", "branch"):
                continue
            location = (fields["f"], fields["l"], fields["n"], fields["t"], fields.get("o", ""))
            named.add(location)
            if count > 0:
                hit.add(location)
    return named, hit


def read_cover(path):
    points = set()
    if not os.path.exists(path):
        return points
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = COVER_LINE.match(line.strip())
            if match and int(match.group(2)) > 0:
                points.add(match.group(1))
    return points


def read_run(base):
    """Verdict, CPU seconds and reached points of every test of the run. Points of
    rtl/ count for every test with data, as run_coverage.sh merges them; cover points
    only for passing tests, as summarize.py adds them up."""
    verdicts, seconds = {}, {}
    with open(os.path.join(base, "results.txt"), encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2 and words[0] in ("PASS", "FAIL") and words[1] != "build":
                verdicts[words[1]] = words[0]
    with open(os.path.join(base, "seconds.txt"), encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2:
                seconds[words[0]] = int(words[1])
    reached = {}
    for test, verdict in verdicts.items():
        path = os.path.join(base, "dat", test + ".dat")
        if not os.path.exists(path):
            if verdict == "PASS":
                sys.exit(f"select_tests.py: no data of {test}")
            reached[test] = None
            continue
        named, hit = read_points(path)
        cover = read_cover(os.path.join(base, "log", test + ".log")) if verdict == "PASS" else set()
        reached[test] = (named, {("hit",) + k for k in hit}, {("cover", p) for p in cover})
    return verdicts, seconds, reached


def points_of(entry):
    return set() if entry is None else entry[0] | entry[1] | entry[2]


def review_tests(names):
    """Tests that a row of the design review names in full or as NAME and _SUFFIX."""
    with open(REVIEW, encoding="utf-8") as handle:
        text = handle.read()
    found = set()
    last = None
    for word in re.findall(r"``([A-Za-z0-9_*]+)``", text):
        if word in names:
            found.add(word)
            last = word
        elif word.startswith("_") and last:
            stem = re.sub(r"_[a-z0-9]+_[0-9]+$|_[0-9]+$", "", last)
            for candidate in (stem + word, last.rsplit("_", 1)[0] + word):
                if candidate in names:
                    found.add(candidate)
    return found


SIMULATOR_ONLY = "# Simulator only"


def read_landing(path):
    """Test lines of a per-landing list, and the names of those that coverage runs."""
    tests, coverage = {}, set()
    part = coverage
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip()
            if line.startswith(SIMULATOR_ONLY):
                part = set()
            elif line and not line.lstrip().startswith("#"):
                tests[line.split()[0]] = line
                part.add(line.split()[0])
    return tests, coverage


def write_list(args, full, verdicts, seconds, reached):
    always = set(args.always)
    missing = always - set(full)
    if missing:
        sys.exit(f"select_tests.py: not in {FULL_LIST}: {' '.join(sorted(missing))}")
    units = {t for t in full if not t.startswith("top_")}
    review = {t for t in review_tests(set(full)) if not MEASUREMENT.search(t)
              and seconds.get(t, SHORT_SECONDS + 1) <= SHORT_SECONDS}
    # A test that left no data, a failing one, adds nothing to the figures and stays out
    kept = set(review)

    # Going from the most expensive test to the cheapest, a test stays out when the
    # tests in or still to come reach every point it reaches. Range runs go first, so
    # that they stay out wherever other tests reach their points.
    count = collections.Counter(k for t in verdicts for k in points_of(reached[t]))
    order = sorted(verdicts, key=lambda t: (not MEASUREMENT.search(t), -seconds.get(t, 0), t))
    for test in order:
        if test in kept:
            continue
        points = points_of(reached[test])
        # A unit testbench that the full list leaves out runs in every coverage run
        if test in full and all(count[k] > 1 for k in points):
            count.subtract(points)
        else:
            kept.add(test)
    covered = [t for t in full if t in kept]
    rest = [t for t in full if t not in kept and (t in units or t in always)]
    total = sum(seconds.get(t, 0) for t in verdicts)
    used = sum(seconds.get(t, 0) for t in covered)
    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write("# Generated by dv/coverage/select_tests.py; do not edit by hand.\n")
        if args.header:
            handle.write(f"# {args.header}\n")
        handle.write(f"# Per-landing tests, {len(covered) + len(rest)} of the {len(full)} of {FULL_LIST}. "
                     f"The coverage target runs the first\n"
                     f"# {len(covered)}, which reach every point that the full list reaches, in "
                     f"{used} of its {total} CPU seconds.\n")
        for test in covered:
            handle.write(full[test] + "\n")
        handle.write(f"{SIMULATOR_ONLY}: the other unit tests and the 8-bit ladder measurements\n")
        for test in rest:
            handle.write(full[test] + "\n")
    print(f"{args.output}: {len(covered) + len(rest)} of {len(full)} tests, coverage runs "
          f"{len(covered)} of {len(verdicts)} in {used} of {total} CPU seconds")
    return 0


def check_list(args, full, verdicts, reached):
    failed = False
    landing, coverage = read_landing(args.check)
    for test, line in landing.items():
        if full.get(test) != line:
            print(f"FAIL {test}: its line differs from {FULL_LIST} or is not there")
            failed = True
    for test in full:
        if not test.startswith("top_") and test not in landing:
            print(f"FAIL {test}: a unit or model test missing from {args.check}")
            failed = True
    reach = collections.defaultdict(set)
    for test in verdicts:
        for point in points_of(reached[test]):
            reach[point].add(test)
    have = set()
    for test in coverage:
        if test in verdicts:
            have |= points_of(reached[test])
    missed = sorted(set(reach) - have, key=str)
    for point in missed:
        print(f"FAIL point {' '.join(point)}: reached only by {' '.join(sorted(reach[point]))}")
    failed = failed or bool(missed)
    print(f"{args.check}: its coverage part reaches {len(reach) - len(missed)} of the "
          f"{len(reach)} points that the full list reaches")
    print(f"landing list: {0 if failed else 1} passed, {1 if failed else 0} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage_dir")
    mode = parser.add_mutually_exclusive_group(required=True)
    mode.add_argument("--output")
    mode.add_argument("--check")
    parser.add_argument("--always", nargs="*", default=[])
    parser.add_argument("--header", default="")
    args = parser.parse_args()
    full = read_list(FULL_LIST)
    verdicts, seconds, reached = read_run(args.coverage_dir)
    if args.check:
        return check_list(args, full, verdicts, reached)
    return write_list(args, full, verdicts, seconds, reached)


if __name__ == "__main__":
    sys.exit(main())
