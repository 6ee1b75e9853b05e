# Watzmann-ME

Watzmann-ME is a motion estimation block for a data-center transcoding ASIC
(ASAP7, one 480 MHz clock). It searches the pictures of an adaptive-bitrate ladder
for motion and writes one 64-byte record per 16x16 block and reference, holding the
best quarter-pel vector and cost of each of nine partitions and the bi-prediction
cost. Software drives it through an AXI4-Lite register port and a descriptor ring in
memory; all picture, record and ring traffic goes through one AXI4 128-bit master.

```
            +---------------------------------------------------------------+
 AXI4-Lite  |  ctl ---job table---> sched --stripes--> mvp --searches--+     |
 ---------->|   |  registers,        |  walk,           predictors,   |     |
 irq <------|   |  rings, abort      |  windows         centres       v     |
            |   |                    +--window cmds--> swm ==19x16==> ime   |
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

- Descriptor ring of picture jobs with validation (twelve reason codes), producer
  offsets between jobs, written-row watermarks, completions in ring order with a
  software read index, faults, abort and a level interrupt.
- Four-rung ladders: layers started lowest first, spatial predictors scaled from the
  lower rung and temporal predictors scaled by picture distance.
- Level C and Level C+ stripes with a row-average window centre per stripe and
  reference, clamped so every window overlaps the picture.
- Four 80-row by 128-column search windows as rings of 16-column slots, chained or
  merged to 256 columns, with edge replication during fill.
- Paired current pictures sharing the windows of common references.
- Integer search of four candidates a cycle (1,024 absolute differences) with nine
  partition minima and an exact tie-break.
- Half- and quarter-pel refinement of every partition with a programmable separable
  filter of up to eight taps, 64 cycles a search.
- Bi-prediction cost, 64-byte records and per-picture cost sums.
- One AXI4 128-bit master with 64 read bursts in flight (32 by configuration) and an
  AXI4-Lite register port; register header in `sw/wme_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog of the block, one folder per unit, `wme.f` lists the whole design |
| `dv/` | unit testbenches, top-level testbench, reference model, test inputs |
| `doc/` | specification, architecture, design review, test plan, known issues |
| `sw/` | register header for software |
| `syn/` | timing constraints |
| `tools/` | wrappers of the flow's tools, their versions and which runs each step |

## Running

The test command is

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator -Wall and slang. `make test` runs every unit and
top-level test listed in `dv/tests.list` in the simulator and projects the measured
targets. `make elab` runs the structural check (no latch, loop,
undriven or multiply driven net). `make coverage` measures line and branch coverage
of `rtl/` in Verilator over the same tests, and `make formal` runs the SymbiYosys
jobs of `dv/formal/`. `make mutants` applies each one-line fault of
`dv/mutants/mutants.tsv` to a copy of the RTL and runs its test. The tools used for each step are listed in
[tools/README.rst](tools/README.rst).

## Measured results

Measured by `make test` in the simulator, at 300-cycle read latency with random
write backpressure, on the ladder's real heights with reduced widths, and projected
to the full ladder by `dv/perf/project.py`.

| Figure | Target | Measured | Tests |
|---|---|---|---|
| Ladder load at 60 pictures per second, GOP-8 | at most 85% of 480 MHz | 81.9% (393.1 Mcycles/s) | `top_perf_top_41`, `top_perf_small_44` |
| Cycles per search, top rungs / 960x540 | | 64.0 / 326.3 | `top_perf_top_41`, `top_perf_small_44` |
| SAD array busy while a stripe is active | at least 90% | 93.4% | `top_perf_occupancy_45` |
| Reference bytes, Level C+ against Level C | at least 30% fewer | 32.4% fewer | `top_perf_top_41`, `top_perf_top_c_42` |
| Reference bytes, pairing against independent | at least 20% fewer | 26.6% fewer | `top_perf_top_41`, `top_perf_top_nopair_43` |
| Read bandwidth at 300-cycle latency, 64 / 32 bursts | | 13.1 / 6.6 bytes per cycle | `unit_rdma_s1`, `unit_rdma_32_s3` |
| Top-rung cycles per search and array busy at 32 bursts | | 101.0, 58.8% | `top_perf_top_32_46` |
| Job boundary, top rungs at 20 blocks wide | | 271 cycles | `top_perf_top_41` |
| SAD array busy, ±48 by ±24, one / two references, merged ±96 | at least 90% | 69.8% / 80.1% / 51.7% (missed) | `top_range_p48_61`, `top_range_b48_62`, `top_range_merged96_65` |

The top-rung tests run 720 rows by 320 pixels and the 960x540 test 540 rows by 128
pixels.

`make coverage` measures 99.3% of the RTL's lines and 98.7% of its branches, and
every one of the test plan's 137 functional cover points is hit.
`make formal` proves the read engine's burst tracking and the bounded wait of each
read client by k-induction at depth 4, and checks the window memory's slot reuse for
20 cycles. Of the 30 mutants of `dv/mutants`, 26 are killed by their tests, three are
proved equivalent by eqy on every run and one is waived. The whole `.ci/run` took 42
minutes on 8 cores, more than the half hour it aims at, mostly in the simulator's
tests (19 minutes) and the coverage run (16 minutes).

`make synth` maps the full-size design to ASAP7 at the slow corner with the
register-file macros: 1.88 million cells (216,000 registers), 303,000 um2, and the
2080 ps clock met with 45 ps to spare by the synthesis tool's layout estimate. Place
and route has not been run.
