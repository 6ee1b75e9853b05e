# Watzmann-ME

Watzmann-ME is a motion estimation block for a data-center transcoding ASIC
(ASAP7, one 480 MHz clock). It searches the pictures of an adaptive-bitrate ladder
for motion and writes one 64-byte record per 16x16 block and reference, holding the
best quarter-pel vector and cost of each of nine partitions and the bi-prediction
cost. On request it also writes one area record per 64x64 area and reference, with
the 64x64, 64x32, 32x64 and 32x32 results summed from the same 16x16 SADs. Each job
searches 8-bit luma or 10-bit luma stored in two planes, with exact 10-bit costs. Software
drives it through an AXI4-Lite register port and a descriptor ring in
memory; all picture, record and ring traffic goes through one AXI4 128-bit master.

This is release 1.3, which lets each list of a current picture name up to four
references (ID register 0x574D0103). The further references come from a search table,
and a job is walked in passes of up to eight searches. A job with one reference per
list gives the same reads, records and sums as in release 1.2. Every test of the suite
passes apart from the occupancy shapes and the twelve chroma tests listed in the known
issues. A pass of four searches of one picture on four windows takes 64.00 cycles per
search, as the same searches do as
jobs without further references. Every unit whose RTL changed was laid out again and
meets setup and hold at both corners, three of them after a second attempt with a
hold repair after routing. Every unit and every piece of fme is proved against its RTL (see
[Layout and netlists](#layout-and-netlists)). `.ci/run` runs a per-landing list and takes 46 minutes
40 seconds on 2 cores, over the 40 minutes that would leave room for a machine 2.5
times slower per core, and `make regress` runs the rest at each release (see the
known issues).

Release 1.4 will add a chroma term to the cost of the fractional refinement. It is
specified (interface specification, Chroma term in the cost) and in the reference
model, and its two largest parts, fme's chroma engine and swm's chroma copy, exist as
submodules with their own unit tests, linted and synthesized alone. They are not yet
part of the block, which still searches luma only, and the twelve top-level chroma
tests that need the term fail (see the known issues).

```
            +---------------------------------------------------------------+
 AXI4-Lite  |  ctl ---job table---> sched --stripes--> mvp --searches--+     |
 ---------->|   |  registers,        |  walk,           predictors,   |     |
 irq <------|   |  rings, abort      |  windows         centres       v     |
            |   |                    +--window cmds--> swm ==19x16==> ime   |
            |   |                    |       wdma <-areas- agg <-SADs-+     |
            |   |                    +--block cmds---> cur ==block==>  |    |
            |   |                                      swm ==24x4===> fme   |
            |   +--completions--+                                      |    |
            |                   v                                      v    |
            |  rdma <== tiles, blocks, records, descriptors   wdma <- bip   |
            +---|-------------------------------------------------|---------+
                +------------------ AXI4 128-bit master ----------+
```

## Features

The specification is [doc/interface.rst](doc/interface.rst) and the design is
explained in [doc/architecture.rst](doc/architecture.rst). Everything below is in the
RTL, wired into `wme_top` and tested at the top level against the reference model;
[doc/known_issues.rst](doc/known_issues.rst) lists what is not done.

- Descriptor ring of picture jobs with validation (fifteen reason codes), producer
  offsets between jobs, written-row watermarks, completions in ring order with a
  software read index, faults, abort and a level interrupt.
- Four-rung ladders: layers started lowest first, spatial predictors scaled from the
  lower rung and temporal predictors scaled by picture distance.
- Level C and Level C+ stripes with a row-average window centre per stripe and
  reference, clamped so every window overlaps the picture.
- Four 80-row by 128-column search windows as rings of 16-column slots, chained or
  merged to 256 columns, with edge replication during fill.
- Next-stripe fills: the next stripe, of the same job or the next one, fills the
  rings and slots that the current stripe leaves, with the current stripe's reads
  first and at most half the read bursts given to reads ahead.
- Paired current pictures sharing the windows of common references.
- Integer search of four candidates a cycle (1,024 absolute differences) with nine
  partition minima, an exact tie-break and a double-buffered cost table, so a job
  starts right behind the previous one.
- Half- and quarter-pel refinement of every partition with a programmable separable
  filter of up to eight taps, 112 interpolated samples a cycle and a search every 64
  cycles, from planes sized by partition.
- Bi-prediction cost, 64-byte records and per-picture cost sums.
- Up to four references per list: further references in a search table that ctl
  reads after the descriptor, validated like the descriptor's own searches, walked in
  passes of up to eight searches and four windows planned first-fit at fetch, with one
  window per distinct reference in a pass, centres shared over up to eight searches,
  bi-prediction per reference index and each table search's sums written back into
  its entry. A job with one reference per list reads, searches and writes exactly as
  in release 1.2.
- 10-bit luma, chosen per job: an MSB plane in the 8-bit tile format and an LSB
  plane of 16-row tiles behind it, read once per stripe like the MSB tiles, 10-bit
  samples from the window fill to the record, filter sums exact at 10 bits with the
  clip taken per search, and area costs of 23 bits. An 8-bit job gives the records
  of version 1.1 bit for bit, and the depth adds no cycle to a search.
- Partition aggregation, chosen per job: the nine partitions of each 64x64 area
  (64x64, 64x32, 32x64 and 32x32) at integer pel, from the 16x16 SADs of the
  refinement regions, with a carried list of four candidates across the two stripes of
  an area, written as area records after the block records, with no cycle added per
  search in the runs below.
- One AXI4 128-bit master with 64 read bursts in flight (32 by configuration) and an
  AXI4-Lite register port; register header in `sw/wme_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog of the block, one folder per unit, `wme.f` lists the whole design |
| `dv/` | unit testbenches, top-level testbench, reference model, gate-level harness, test inputs |
| `doc/` | specification, architecture, design review, test plan, known issues |
| `sw/` | register header for software |
| `syn/` | timing constraints, and the layout settings of every unit in `syn/layout` |
| `tools/` | wrappers of the flow's tools, their versions and which runs each step |

## Running

CI (`.ci/run`) runs the per-landing checks at every landing:

```
make -k -j"$(nproc)" lint test elab coverage formal mutants
```

`make lint` runs Verilator -Wall and slang. `make test` compiles each testbench once
and runs the tests of `dv/tests_landing.list` from that build in the simulator,
longest first, then projects the four targets of the 8-bit ladder from its
measurements. The list holds every unit test, the top-level tests that reach every
line, branch and cover point that the full list reaches, the short tests of the
design review and the five 8-bit ladder measurements; the rule is in the test plan
(Running the suite). `make elab` runs the structural check (no latch, loop, undriven
or multiply driven net). `make coverage` measures line and branch coverage of `rtl/`
in Verilator over the coverage part of the same list, and `make formal` runs the
SymbiYosys jobs of `dv/formal/`. `make mutants` applies each one-line fault of
`dv/mutants/mutants.tsv` that has a test to a copy of the RTL and runs that test. Under
`make -j` the targets share the cores. `FILTER='regex'` picks tests by name, and
every job stops and fails after 15 minutes (`JOB_TIMEOUT`).

A release also needs `make regress`, which runs outside CI at every release
sign-off. It runs every test of `dv/tests.list` in the simulator (the 10-bit,
aggregation, further-reference, 32-burst and range runs and every listed occupancy
shape among them) with the projection of all 15 measurements, coverage over the full
list (`COVERAGE_ALL=1`), the check that the per-landing list still reaches every
point that the full list reaches, and the equivalence proofs of the four proved
mutant rows. `make landing-list` then writes the per-landing list
again from that coverage run.

Sign-off runs outside CI: `make synth` (full-size synthesis), `make pnr` (layout of
every unit, `UNIT=wme_cur` for one), `make unit-area` (cells, registers, macros and
area of the units that `make pnr` synthesized), `make equiv UNIT=...` (routed netlist
against the RTL) and `make gl NETLIST=...` (gate-level runs of the synthesized
netlist). The
tools used for each step are listed in [tools/README.rst](tools/README.rst).

## Measured results

Measured in the simulator at 300-cycle read latency, on the ladder's real heights
with reduced widths, and projected to the full ladder by `dv/perf/project.py`. The
runs that measure how busy the SAD array is (the occupancy and range runs) write
under random backpressure, with write ready in about half of the cycles. The ladder load,
cycles per search, traffic and further-reference runs write with ready always high. The read-port bound is the array's busy
share that the bytes read per search allow at the 13.1 bytes per cycle of
`unit_rdma_s1`.

| Figure | Target | Measured | Tests |
|---|---|---|---|
| Ladder load at 60 pictures per second, GOP-8 | at most 85% of 480 MHz | 81.8% (392.8 Mcycles/s) | `top_perf_top_41`, `top_perf_small_44` |
| Cycles per search, top rungs / 960x540 | | 64.0 / 326.0 | `top_perf_top_41`, `top_perf_small_44` |
| SAD array busy while a stripe is active | at least 90% | 93.6% | `top_perf_occupancy_45` |
| Reference bytes, Level C+ against Level C | at least 30% fewer | 32.4% fewer | `top_perf_top_41`, `top_perf_top_c_42` |
| Reference bytes, pairing against independent | at least 20% fewer | 26.6% fewer | `top_perf_top_41`, `top_perf_top_nopair_43` |
| Ladder load with aggregation on every job | at most 85% of 480 MHz | 81.8% (392.8 Mcycles/s) | `top_perf_agg_top_47`, `top_perf_agg_small_48` |
| Cycles per search with aggregation, top rungs / 960x540 | | 64.0 / 326.0 | `top_perf_agg_top_47`, `top_perf_agg_small_48` |
| SAD array busy with aggregation | at least 90% | 93.6% | `top_perf_agg_occupancy_49` |
| Reference bytes with aggregation, Level C+ / pairing | at least 30% / 20% fewer | 32.4% / 26.6% fewer | `top_perf_agg_top_47`, `top_perf_top_c_42`, `top_perf_agg_top_nopair_50` |
| Ladder load, 10-bit ladder | at most 85% of 480 MHz | 82.1% (394.3 Mcycles/s) | `top_perf_top10_313`, `top_perf_small10_316` |
| Cycles per search, 10-bit top rungs / 960x540 | | 64.3 / 326.0 | `top_perf_top10_313`, `top_perf_small10_316` |
| SAD array busy, 10-bit ladder | at least 90% | 92.4% | `top_perf_occupancy10_317` |
| Reference bytes at 10 bits, Level C+ against Level C | at least 30% fewer | 32.6% fewer | `top_perf_top10_313`, `top_perf_top_c10_314` |
| Reference bytes at 10 bits, pairing against independent | at least 20% fewer | 26.7% fewer | `top_perf_top10_313`, `top_perf_top_nopair10_315` |
| Bytes read per search at 10 bits, top rungs (8 bits) | | 747.5 (617.1), 57.1 port cycles | `top_perf_top10_313`, `top_perf_top_41` |
| Read bandwidth at 300-cycle latency, 64 / 32 bursts | | 13.1 / 6.6 bytes per cycle | `unit_rdma_s1`, `unit_rdma_32_s3` |
| Job overhead, top rungs at 20 blocks wide | | 2.0 cycles a job (271 before the double-buffered cost table and fills across jobs) | `top_perf_top_41` |
| Top rungs, Level C: cycles per search, busy, bound | | 72.2, 83.7%, 92.8% | `top_perf_top_c_42` |
| Top rungs, pairing off: cycles per search, busy | | 64.0, 92.4% | `top_perf_top_nopair_43` |
| 10-bit top rungs, Level C: cycles per search, busy, bound | | 87.6, 68.8%, 76.5% | `top_perf_top_c10_314` |
| 10-bit top rungs, pairing off: cycles per search, busy, bound | | 76.9, 77.0%, 85.7% | `top_perf_top_nopair10_315` |
| Ladder load at 32 read bursts | at most 85% of 480 MHz | 122.5% (588.2 Mcycles/s, missed) | `top_perf_top_32_46`, `top_perf_small_32_446` |
| Top rungs at 32 bursts: cycles per search, busy, bound | | 103.5, 58.8%, 64.2% | `top_perf_top_32_46` |
| 960x540 at 32 bursts: cycles per search | | 326.0 | `top_perf_small_32_446` |
| SAD array busy, one reference at ±48 / ±40 / ±33 by ±24 (bound 79.0%) | at least 90% | 70.8% / 70.8% / 70.9% (missed) | `top_range_p48_61`, `_p40_63`, `_p33_64` |
| SAD array busy, two references at ±48 / ±40 / ±33 by ±24 (bound 90.5%) | at least 90% | 79.4% / 79.9% / 79.5% (missed) | `top_range_b48_62`, `top_fill_b40_139`, `top_fill_b33_140` |
| SAD array busy, merged ±96 by ±24 (bound 79.0%) | at least 90% | 66.4% (missed) | `top_range_merged96_65` |
| Cycles per search inside stripes, P picture with four references / as two jobs | within 1% | 64.00 / 64.00 | `top_perf_refs_p_541` |
| The same, B picture with two per list / as two jobs | within 1% | 64.00 / 64.00 | `top_perf_refs_p_541` |
| The same, B picture with four per list on four pictures, one pass / as four jobs | within 1% | 64.00 / 64.00 | `top_perf_refs_b_542` |
| The same, B picture with four per list on eight pictures, two passes / as four jobs | within 1% | 64.00 / 64.00 | `top_perf_refs_b_542` |
| The same, pair with two per list, pairing on / off, against pair jobs | within 1% | 64.00 / 64.00 against 64.00 | `top_perf_refs_pair_543` |

The top-rung tests run 720 rows by 320 pixels and the 960x540 test 188 rows by 128
pixels. The measurements of further references run 256 rows by 320 pixels with the
top rung's settings, each job beside the jobs without further references that search
the same references, and their 1% margin is the test's own (the architecture sets no
new target); every one of their reference byte counts matches the traffic rules, and
with boundaries included every configuration stays within 2%. Aggregation needs Level C+, so its Level C+ figure is set against the same
Level C run as without it. Every figure with aggregation on equals the figure with it
off, and at the smallest regions of a four-search job `top_review_agg_rate_253`
measures 64.0 cycles per search with it off and on. The 10-bit runs use 10-bit
clips of the same ladder, and the 8-bit figures are those of version 1.1. At 10 bits
the top rungs read about a quarter more, which still fits the read port on the
paired Level C+ workload but leaves Level C and unpaired top-rung jobs port bound.

`make coverage` measures 99.0% of the RTL's lines (1,533 of 1,549) and 98.3% of its
branches (1,664 of 1,692), the chroma submodules included, and every one of the test
plan's 173 functional cover points is hit. It runs the 75 tests of the per-landing list
that reach every point that the whole list reaches, and the full list's coverage in
`make regress` gave the same figures on a2e9bc6 (see the test plan). `make formal` runs
12 tasks: it proves the
read engine's burst tracking and the bounded wait of each read client by k-induction
at depth 4, proves that agg writes exactly one record per closed area and search by
k-induction at depth 2 (pictures of up to 5 by 5 blocks), checks the window memory's
slot reuse for 20 cycles in five tasks (cover at depth 14) and wdma's sum writes and completion
order for 16 cycles. Of the 88 mutant rows of `dv/mutants`, 82 are killed by their
tests and m36 and m101 are waived at every landing, and m18, m29, m30 and m77 are proved
equivalent in `make regress` (on a2e9bc6); the rows and their results are in the mutant
notes.

The figures of `top_perf_top_41` to `top_perf_occupancy_45` and of the unit tests are
measured by `make test` at every landing. The other figures of the table come from
runs that only `make regress` makes: the aggregation, 10-bit, 32-burst and
further-reference measurements and the range shapes. `make regress` on a2e9bc6, on 8
cores with nothing else running, took 35 minutes 8 seconds (16,575 CPU seconds): 268
tests passed, none failed and the 19 known failures were reported (the 7 occupancy
shapes and the 12 chroma tests that need the term), every projection passed with the
figures of the table, coverage over the full list gave 99.0% of lines and 98.3% of
branches with 173 of 173 cover points, and the four proved mutant rows were
equivalent. Its check of the per-landing list failed, as it must, because the list
predated the chroma unit tests, which alone reach the lines of the chroma submodules.
`make landing-list` then wrote the list again from that run (a55769b), and the check
passes on it. Against the last whole run, three figures moved in the last digit:
10-bit ladder load 82.2% to 82.1%, Level C cycles per search 72.1 to 72.2 and 10-bit
unpaired 77.0 to 76.9.

On 23a4c10 a fresh clone with an empty HOME passed every target of `.ci/run` in 46
minutes 40 seconds on 2 cores (`taskset -c 0,1`, 5,588 CPU seconds, 2,318 in the 122
tests of the test target) and in 15 minutes 34 seconds on 6 cores. Before the chroma
submodules, a fresh clone of 96ff513 with an empty HOME passed
every target of `.ci/run` in 42 minutes 37 seconds, with 5,104 CPU seconds, 2,156 of
them in the 115 tests of the test target. That is over the 40 minutes that would leave
room for a machine 2.5 times slower per core (see the known issues). To compare a run
elsewhere with these, `top_random_11` alone on one core took 36 CPU seconds from a
fresh compile cache (on 0c45565). The CI time per target is in the test plan.

## Layout and netlists

`make synth` maps the full-size design of release 1.3 to ASAP7 at the slow corner
with the register-file and RAM macros: 2,064,547 cells (349,296 registers),
386,656 um2, and the 2080 ps clock met with 52 ps to spare by the synthesis tool's
layout estimate (on commit adc567f with the agg assertion of 7f41582, which synthesis
does not read; release 1.2 had 2,005,092 cells, 336,933 registers, 361,429 um2 and
64 ps). Its latest path runs from a rounding register of fme's filter into its
stage-5 diagonal register. It also writes `area.txt`, the registers,
macros and area of each unit.
The window memory has 144 register files: the IME copy 64 for its high banks and
81,920 bits of low banks in flops (85,192 registers and 42,454 um2 of registers and
macros), and the FME copy 80 (48 for its high banks, 32 for its low banks; 22,216
um2). wme_agg keeps its 64 register files (48 for the quadrant maps, 16 for the
carried entries) and wme_cur its two. wme_mvp has 96 RAM macros (35,062 um2), wme_ctl
two register files for its search parameters and wme_wdma its 13. `make unit-area` gave the same split for the
netlists that `make pnr` synthesized unit by unit on the RTL before fme's sample
registers: wme_swm 439,628 cells (144 macros, 101,810 um2), wme_agg 83,561 cells
(64 macros, 30,892 um2) and wme_cur 33,748 cells (2 macros, 5,520 um2).

`make pnr` lays out each of the eleven units on its own at full size from one
configuration and one set of port budgets (`syn/layout`). wme_fme is laid out by its
submodules, as six pieces from the same configuration and constraints, because laid
out whole it peaked at 22.6 GB of the machine's 23.5 GB; by pieces the largest peak
is 9.3 GB. On the RTL of release 1.3 (3562e2c) every unit was laid out again except
wme_rdma and wme_swm, whose RTL is that of release 1.2, wme_sched again on e49c763,
which holds the stripe request behind a stripe on four windows, and wme_ctl again on
e876765, whose counters drop the events in flight at a clear and whose fetch starts no
table read in the cycle of a fault. Every unit and piece routed
with every net connected and no router DRC fault, and every one meets setup at the
slow and fast corners with extracted wires, and hold at both corners too. At the
first attempt wme_cur, wme_bip and fme's top missed hold at the fast corner by 0.7 to
4.6 ps at one endpoint each. A second attempt repaired hold once more on the extracted
wires after routing and closed all three (see the layout notes). bip and ime were
given a lower utilization so that their wider ports fit the die's edge. `make equiv` proved the routed netlists of every
unit laid out on 3562e2c, sched on e49c763 and ctl on e876765 equal to the RTL, and of fme's pieces those of its top,
sad, filter, select and both views, each against its RTL with the same
submodules as boxes. The port budgets leave 100 ps between
units for the wires of the full chip, which no run has checked.
`make gl` runs the full-size netlist of `make synth` in the simulator: on the
netlist above the one-block test, a one-area aggregation test, a 10-bit one-block test and a B
picture with two references in each list pass on it against the model, and started
from unknown state it leaves reset with every control output known. Figures per unit are in [syn/layout/README.rst](syn/layout/README.rst) and
[doc/test_plan.rst](doc/test_plan.rst).
