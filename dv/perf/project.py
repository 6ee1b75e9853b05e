#!/usr/bin/env python3
"""Ladder load, occupancy and traffic ratios from the perf test logs, with partition
aggregation off and on, with 10-bit pictures and with 32 read bursts.

Usage: project.py LOG...  (the logs of perf_top, perf_top_c, perf_top_nopair,
perf_small, perf_occupancy, of their perf_agg_ runs, of their 10-bit runs
ending in 10 and of the perf_top and perf_small runs at 32 read bursts, in any order)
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

# Read port rate of 64 bursts at 300 cycles of latency, measured by unit_rdma_s1
PORT_BYTES_PER_CYCLE = 13.1
PORT_TEST = "unit_rdma_s1"

# The same at 32 bursts, measured by unit_rdma_32_s3
PORT_BYTES_PER_CYCLE_32 = 6.6
PORT_TEST_32 = "unit_rdma_32_s3"

# The logs of a run at 32 bursts print the same test name as the default build, so
# such a run is told by its list name (top_perf_top_32_46) and keyed with this suffix
BURSTS_32_LOG = re.compile(r"_32_\d+\.log$")
BURSTS_32_SUFFIX = "_32"

PICTURES_PER_SECOND = 60
GOP = 8
SEARCHES_PER_GOP = 15
JOBS_PER_GOP = 4

# Width, height and the measurement of its shape
LADDER = [
    (3840, 2160, "top"),
    (1920, 1080, "top"),
    (1280, 720, "top"),
    (960, 540, "small"),
]

# Tests that measured each set. Aggregation needs Level C+, so the Level C+ saving
# with aggregation is taken against the same Level C run as without it.
SETS = [
    ("off", {
        "top": "perf_top",
        "level_c": "perf_top_c",
        "nopair": "perf_top_nopair",
        "small": "perf_small",
        "occupancy": "perf_occupancy",
    }),
    ("on", {
        "top": "perf_agg_top",
        "level_c": "perf_top_c",
        "nopair": "perf_agg_top_nopair",
        "small": "perf_agg_small",
        "occupancy": "perf_agg_occupancy",
    }),
    ("10-bit", {
        "top": "perf_top10",
        "level_c": "perf_top_c10",
        "nopair": "perf_top_nopair10",
        "small": "perf_small10",
        "occupancy": "perf_occupancy10",
    }),
    ("32-burst", {
        "top": "perf_top_32",
        "small": "perf_small_32",
    }),
]

# Column heads and the sets whose misses are listed with their read-port bound
HEADS = {"off": "aggregation off", "on": "aggregation on", "10-bit": "10-bit",
         "32-burst": "32 read bursts"}
BOUND_SETS = ("10-bit", "32-burst")
PORT_RATES = {"32-burst": (PORT_BYTES_PER_CYCLE_32, PORT_TEST_32)}

# Misses that the known issues list, which are reported but do not fail the run.
# The requirements name 32 bursts, and at 32 the top rungs are bound by the read port.
KNOWN_MISSES = {("32-burst", "throughput"): "known issue, 32 read bursts"}


class Missing(Exception):
    pass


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
            if BURSTS_32_LOG.search(os.path.basename(path)):
                fields["test"] += BURSTS_32_SUFFIX
            runs[fields["test"]] = fields
    return runs


def value(runs, test, field):
    if test not in runs or field not in runs[test]:
        raise Missing(f"no '{field}' from {test}")
    return float(runs[test][field])


def rung_demand(width, height):
    blocks_x = math.ceil(width / 16)
    blocks_y = math.ceil(height / 16)
    jobs = PICTURES_PER_SECOND / GOP * JOBS_PER_GOP
    searches = PICTURES_PER_SECOND * blocks_x * blocks_y * SEARCHES_PER_GOP / GOP
    stripes = jobs * math.ceil(blocks_y / 2)
    return blocks_x, jobs, searches, stripes


def figures(runs, tests):
    result = {"rungs": []}
    total = 0.0
    for width, height, shape in LADDER:
        test = tests[shape]
        blocks_x, jobs, searches, stripes = rung_demand(width, height)
        # The first stripe's predictor reads grow with the width, so the job overhead
        # is scaled from the measured width as an upper bound
        job_scale = blocks_x / math.ceil(value(runs, test, "width") / 16)
        cycles = (searches * value(runs, test, "cycles per search")
                  + stripes * value(runs, test, "stripe overhead cycles")
                  + jobs * job_scale * value(runs, test, "job overhead cycles"))
        total += cycles
        result["rungs"].append(cycles)
    result["total"] = total
    result["load"] = total / CLOCK_HZ
    result["top cycles"] = value(runs, tests["top"], "cycles per search")
    result["small cycles"] = value(runs, tests["small"], "cycles per search")
    result["top bytes"] = value(runs, tests["top"], "reference bytes")

    # A set without occupancy or traffic runs projects the load only
    if "occupancy" in tests:
        result["busy"] = value(runs, tests["occupancy"], "busy ratio")
    if "level_c" in tests:
        result["level c bytes"] = value(runs, tests["level_c"], "reference bytes")
        result["cplus saving"] = 1 - result["top bytes"] / result["level c bytes"]
    if "nopair" in tests:
        result["nopair bytes"] = value(runs, tests["nopair"], "reference bytes")
        result["pairing saving"] = 1 - result["top bytes"] / result["nopair bytes"]
    return result


def verdict(ok):
    return "PASS" if ok else "FAIL"


def cell(result, key, scale=1.0, digits=1):
    if result is None or key not in result:
        return "-"
    return f"{scale * result[key]:.{digits}f}"


def port_bound(runs, test, rate=PORT_BYTES_PER_CYCLE, rate_test=PORT_TEST):
    """Port cycles per search that the bytes read per search need at the given port
    rate, beside the measured cycles per search and the occupancy bound."""
    try:
        port_bytes = value(runs, test, "port bytes per search")
        cycles = value(runs, test, "cycles per search")
    except Missing as missing:
        return f"no read-port figures ({missing})"
    port_cycles = port_bytes / rate
    text = (f"{test}: {port_bytes:.1f} bytes read per search at {rate} bytes "
            f"per cycle need {port_cycles:.2f} port cycles per search, "
            f"{cycles:.2f} cycles per search measured")
    if rate_test != PORT_TEST:
        # The test prints its bound at the 64-burst rate, so it is worked out again here
        text += f" ({rate_test})"
        if "array cycles per search" in runs.get(test, {}):
            array_cycles = value(runs, test, "array cycles per search")
            bound = min(1.0, array_cycles / port_cycles)
            text += f", occupancy bound {100 * bound:.1f}%"
    elif "occupancy bound of the read port" in runs.get(test, {}):
        text += f", occupancy bound {runs[test]['occupancy bound of the read port']}"
    return text


def report(ok, text, name, tests, runs, bound_tests, check):
    known = KNOWN_MISSES.get((name, check))
    if ok or not known:
        print(f"{verdict(ok)} {text}")
    else:
        print(f"FAIL ({known}) {text}")
    if not ok and name in BOUND_SETS:
        rate, rate_test = PORT_RATES.get(name, (PORT_BYTES_PER_CYCLE, PORT_TEST))
        for test in bound_tests:
            print(f"     read-port bound: {port_bound(runs, tests[test], rate, rate_test)}")
    return not ok and not known


def main():
    runs = read_logs(sys.argv[1:])
    failed = False
    results = {}
    for name, tests in SETS:
        try:
            results[name] = figures(runs, tests)
        except Missing as missing:
            print(f"FAIL: {HEADS[name]}: {missing}")
            results[name] = None
            failed = True
    names = [name for name, _ in SETS]

    widths = {n: max(16, len(f"Mcycles/s {n}")) for n in names}
    head = "".join(f"  {'Mcycles/s ' + n:>{widths[n]}}" for n in names)
    print(f"rung        searches/s  stripes/s{head}  from")
    for index, (width, height, shape) in enumerate(LADDER):
        _, _, searches, stripes = rung_demand(width, height)
        cycles = ""
        for n in names:
            text = "-" if results[n] is None else f"{results[n]['rungs'][index] / 1e6:.1f}"
            cycles += f"  {text:>{widths[n]}}"
        sources = " / ".join(tests[shape] for _, tests in SETS)
        print(f"{width}x{height:<5} {searches:11.0f} {stripes:10.0f}{cycles}  {sources}")
    print()

    rows = [
        ("cycles per search, top rungs", "top cycles", 1.0, 2, ""),
        ("cycles per search, 960x540", "small cycles", 1.0, 2, ""),
        ("ladder load, % of 480 MHz", "load", 100.0, 1, f"at most {100 * LOAD_LIMIT:.0f}"),
        ("SAD array busy in a stripe, %", "busy", 100.0, 1, f"at least {100 * BUSY_MIN:.0f}"),
        ("reference bytes, top rungs", "top bytes", 1.0, 0, ""),
        ("Level C+ against Level C, % fewer", "cplus saving", 100.0, 1,
         f"at least {100 * CPLUS_SAVING_MIN:.0f}"),
        ("pairing against independent, % fewer", "pairing saving", 100.0, 1,
         f"at least {100 * PAIRING_SAVING_MIN:.0f}"),
    ]
    print(f"{'figure':<38}" + "".join(f" {HEADS[n]:>16}" for n in names) + "  target")
    for label, key, scale, digits, target in rows:
        cells = "".join(f" {cell(results[n], key, scale, digits):>16}" for n in names)
        print(f"{label:<38}{cells}  {target}".rstrip())
    print()

    for name, tests in SETS:
        r = results[name]
        if r is None:
            continue
        label = HEADS[name]

        failed |= report(
            r["load"] <= LOAD_LIMIT,
            f"throughput, {label}: {r['total'] / 1e6:.1f} Mcycles/s, "
            f"{100 * r['load']:.1f}% of 480 MHz (limit {100 * LOAD_LIMIT:.0f}%)",
            name, tests, runs, ("top", "small"), "throughput")

        if "busy" in r:
            failed |= report(
                r["busy"] >= BUSY_MIN,
                f"occupancy, {label}: {100 * r['busy']:.1f}% busy while a stripe is active "
                f"(at least {100 * BUSY_MIN:.0f}%, {tests['occupancy']})",
                name, tests, runs, ("occupancy",), "occupancy")

        if "cplus saving" in r:
            failed |= report(
                r["cplus saving"] >= CPLUS_SAVING_MIN,
                f"Level C+ traffic, {label}: {r['top bytes']:.0f} against "
                f"{r['level c bytes']:.0f} reference bytes, {100 * r['cplus saving']:.1f}% fewer "
                f"(at least {100 * CPLUS_SAVING_MIN:.0f}%)",
                name, tests, runs, ("top", "level_c"), "level c+")

        if "pairing saving" in r:
            failed |= report(
                r["pairing saving"] >= PAIRING_SAVING_MIN,
                f"pairing traffic, {label}: {r['top bytes']:.0f} against "
                f"{r['nopair bytes']:.0f} reference bytes, {100 * r['pairing saving']:.1f}% fewer "
                f"(at least {100 * PAIRING_SAVING_MIN:.0f}%)",
                name, tests, runs, ("top", "nopair"), "pairing")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
