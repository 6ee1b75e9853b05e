#!/usr/bin/env python3
"""Ladder load, occupancy and traffic ratios from the perf test logs.

Usage: project.py LOG...  (the logs of perf_top, perf_top_c, perf_top_nopair,
perf_small and perf_occupancy, in any order)
"""
import math
import os
import re
import sys

CLOCK_HZ = 480e6
LOAD_LIMIT = 0.85
BUSY_MIN = 0.90
CPLUS_SAVING_MIN = 0.30
PAIRING_SAVING_MIN = 0.20

PICTURES_PER_SECOND = 60
GOP = 8
SEARCHES_PER_GOP = 15
JOBS_PER_GOP = 4

# Width, height and the test that measured its shape
LADDER = [
    (3840, 2160, "perf_top"),
    (1920, 1080, "perf_top"),
    (1280, 720, "perf_top"),
    (960, 540, "perf_small"),
]


def read_logs(paths):
    runs = {}
    for path in paths:
        fields = {}
        if not os.path.exists(path):
            print(f"FAIL: no log {path}")
            continue
        with open(path) as log:
            for line in log:
                match = re.match(r"perf: ([a-z+ ]+): (\S+)", line.strip())
                if match:
                    fields[match.group(1)] = match.group(2)
        if "test" in fields:
            runs[fields["test"]] = fields
    return runs


def value(runs, test, field):
    if test not in runs or field not in runs[test]:
        raise SystemExit(f"FAIL: no '{field}' from {test}")
    return float(runs[test][field])


def verdict(ok):
    return "PASS" if ok else "FAIL"


def main():
    runs = read_logs(sys.argv[1:])
    failed = False

    total = 0.0
    print("rung        searches/s  stripes/s  Mcycles/s  from")
    for width, height, test in LADDER:
        blocks_x = math.ceil(width / 16)
        blocks_y = math.ceil(height / 16)
        jobs = PICTURES_PER_SECOND / GOP * JOBS_PER_GOP
        searches = PICTURES_PER_SECOND * blocks_x * blocks_y * SEARCHES_PER_GOP / GOP
        stripes = jobs * math.ceil(blocks_y / 2)
        # The first stripe's predictor reads grow with the width, so the job overhead
        # is scaled from the measured width as an upper bound
        job_scale = blocks_x / math.ceil(value(runs, test, "width") / 16)
        cycles = (searches * value(runs, test, "cycles per search")
                  + stripes * value(runs, test, "stripe overhead cycles")
                  + jobs * job_scale * value(runs, test, "job overhead cycles"))
        total += cycles
        print(f"{width}x{height:<5} {searches:11.0f} {stripes:10.0f} {cycles / 1e6:10.1f}  {test}")
    load = total / CLOCK_HZ
    ok = load <= LOAD_LIMIT
    failed |= not ok
    print(f"{verdict(ok)} throughput: {total / 1e6:.1f} Mcycles/s, {100 * load:.1f}% of 480 MHz "
          f"(limit {100 * LOAD_LIMIT:.0f}%)")

    busy = value(runs, "perf_occupancy", "busy ratio")
    ok = busy >= BUSY_MIN
    failed |= not ok
    print(f"{verdict(ok)} occupancy: {100 * busy:.1f}% busy while a stripe is active "
          f"(at least {100 * BUSY_MIN:.0f}%, perf_occupancy)")

    cplus = value(runs, "perf_top", "reference bytes")
    level_c = value(runs, "perf_top_c", "reference bytes")
    saving = 1 - cplus / level_c
    ok = saving >= CPLUS_SAVING_MIN
    failed |= not ok
    print(f"{verdict(ok)} Level C+ traffic: {cplus:.0f} against {level_c:.0f} reference bytes, "
          f"{100 * saving:.1f}% fewer (at least {100 * CPLUS_SAVING_MIN:.0f}%)")

    unpaired = value(runs, "perf_top_nopair", "reference bytes")
    saving = 1 - cplus / unpaired
    ok = saving >= PAIRING_SAVING_MIN
    failed |= not ok
    print(f"{verdict(ok)} pairing traffic: {cplus:.0f} against {unpaired:.0f} reference bytes, "
          f"{100 * saving:.1f}% fewer (at least {100 * PAIRING_SAVING_MIN:.0f}%)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
