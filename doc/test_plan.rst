Watzmann-ME test plan
=====================

The block is checked at the top level against a transaction-level reference model.
The model reads the same memory image as the block (pictures, descriptors and source
fields), runs every job of a submitted batch in the order its producers require, and
returns for each job the validation reason, every record of every search, the
completion entry and the bytes the traffic rules fix. The testbench drives the
block through its two bus ports, compares every record and completion entry with
the model bit by bit, and checks the bus protocol on both ports throughout.

Reference model
---------------

The model (package ``wme_model_pkg``) is written from the interface specification
alone and favours plain code over speed. A job is computed block by block: the
predictors are read from the source fields, the stripe centres are averaged and
clamped, the integer candidates are searched exhaustively over the refinement
region, and each partition is then refined in the half and quarter passes with the
filter taken from the registers. Records of a job are written back into the model's
memory, so a consumer later in the run reads what its producer wrote.

The model has its own self-test (``tb_wme_model``) with cases worked out by hand:

==================================  ====================================================
Case                                Expected result
==================================  ====================================================
One block moved by (3, -2)          (12, -8) on every partition, cost 20 from the table
Flat pictures, temporal (10, 6)     (8, 4) cost 4 without fractional search, (10, 6)
                                    cost 0 with it (ties broken by magnitude)
Bilinear filter, current sampled    16x16 vector equal to the sampling offset, cost 0,
at (2, 0) ... (-1, -3)              for half, quarter and diagonal positions
Predictor at (400, -200) quarter    centre clamped to (16, -20), tie at (32, -48),
                                    cost 126, two reference tiles
Scaling                             spatial (3, -5) times 2.0 gives (6, -10); temporal
                                    (7, -4) at 2 over -3 gives (-5, 3); saturation
Two references, flat pictures       bi valid only on list 1, bi cost zero
Validation                          reasons 1 to 12 in table order, producer layers
Producer after its consumer         consumer reaches the vector only through the field
Level C+ with pairing               shared centres per stripe, with and without pairing
==================================  ====================================================

Testbench
---------

The testbench (``tb_wme_top``) is built from plain classes:

==================  ===============================================================
Component           Role
==================  ===============================================================
AXI slave memory    Sparse bytes; read latency 300 cycles plus a random spread by
                    default; random return order across IDs with beats interleaved;
                    random AWREADY, WREADY and B delays; SLVERR or DECERR on chosen
                    address ranges for reads and writes; stalls W on request
Lite driver         One read and one write at a time, both may start together
Picture writers     Tile layout, smooth scenes with grain, flat pictures, clips
Ring builders       Descriptors packed from the model's descriptor class
Scoreboard          Completions in ring order, every record of a completed job, the
                    record responses ahead of the completion address
Environment         Reset, register setup, submission, waits, counter checks
==================  ===============================================================

A mismatch names the job, block, search, partition and field with the expected and
seen values. Protocol checks are concurrent assertions in the top module (valid held
with a stable payload, burst shapes, fixed AXI fields, RREADY, RLAST on the fourth
beat, one AWID, nothing valid or ready and no interrupt in reset) and checks in the
slave (ARID reuse, W before AW, WLAST, strobes). A cycle watchdog ends a stuck test
with a fatal error; ``+max_cycles=N`` changes its limit and ``+read_latency=N`` the
memory latency.

Tests are selected with ``+test=NAME`` and listed with their seeds in
``dv/tests.list``. Every test ends with a line ``N passed, M failed`` and a fatal
error when M is not zero. To start the block from a random state, the simulator's
two-state random mode is applied to ``wme_top`` on any test.

Stimulus
--------

Pictures come from a smooth random scene moved by a known pan, so each search has a
clear answer, or from flat pictures where every candidate ties. The ladder tests use
the clips in ``dv/tests/cases``, generated from a synthetic source with a slow
diagonal pan and scaled at the ratios of the real ladder (128x72, 64x36, 43x24 and
32x18). The random test draws sizes, ranges, refinement, lambda, filter, fractional
search, Level C+, references, pairs, predictors, cost table and memory timing.

Features and tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Feature or cover point
     - Tests
   * - Register reset values, masks, strobes, read-only and W1C bits, unmapped space,
       read in the cycle of a write
     - reg_access
   * - P job, one reference, temporal only
     - p_single
   * - Fractional search on and off
     - p_single, one_block, random
   * - B job with two references, bi cost
     - b_two_refs, random
   * - Sizes not a multiple of 16 or 4
     - odd_sizes, random, ladder (43x24)
   * - One-block picture
     - one_block
   * - H.264, HEVC and bilinear filters
     - one_block, random
   * - Lambda and cost table
     - random, flat_costs
   * - Identical costs, tie-break
     - flat_costs
   * - Predictors far outside the window, centre clamps at all four edges, GOP-16
       distances, saturation
     - far_predictors
   * - Validation reasons 1 to 12, merged pairs counted by windows
     - validation
   * - Source is the job's own field
     - own_field
   * - Descriptors naming each other
     - mutual_producers
   * - Producer later in the ring
     - producer_later
   * - Producer still writing (row waits)
     - producer_inflight
   * - Spatial chain across rungs
     - ladder, producer_later, producer_inflight
   * - Read error, source read error
     - read_error
   * - Write error
     - write_error
   * - Descriptor read fault, INIT
     - desc_read_error
   * - Completion write fault, abort and INIT
     - cmpl_write_error
   * - Full descriptor ring, wrap
     - desc_ring_full
   * - Full completion ring, COMPLETION_FULL
     - cmpl_ring_full
   * - Interrupt enables and clearing
     - irq
   * - Abort with reads in flight
     - abort_inflight
   * - Abort with write data stalled
     - abort_wstall
   * - Reset in traffic, first-cycle access
     - reset_midtraffic
   * - Level C+, pairing, merged windows, merged P job followed by a paired B job
     - cplus_pairing, random
   * - Window layouts changing between back-to-back jobs
     - layout_change
   * - Single-window P jobs at ±24 by ±12 across stripe boundaries
     - stripe_boundary
   * - Byte counters, CLEAR_COUNTERS
     - traffic, p_single, cplus_pairing, ladder
   * - Throughput projected to the ladder, cycles per search, stripe and job overhead
     - perf_top, perf_small
   * - Occupancy with write backpressure
     - perf_occupancy
   * - Reference bytes of Level C+ against C, pairing against independent
     - perf_top, perf_top_c, perf_top_nopair
   * - Figures at 32 read bursts
     - perf_top at ``-GReadBursts=32``

The measurement tests check their records against the model like every other test
and print their figures; ``dv/perf/project.py`` projects them to the full ladder and
fails when a target is missed (85% of 480 MHz, 90% occupancy, 30% fewer reference
bytes for Level C+ than Level C and 20% fewer for pairing). The throughput,
occupancy and ladder tests on the small clips print figures only.

Reading of the specification
----------------------------

Where the interface specification leaves a choice, the model takes the following
reading, and the tests depend on it:

* Pairing joins a search of picture A with the first search of picture B on the
  same reference address; searches within one picture are never paired. This gives
  the same pairs as the rule the specification now states.
* A producer whose completion carries any of status bits 1 to 4 makes its consumers
  report source failed, whether it comes earlier or later in the ring.
* Every current block reads four tiles, with tile addresses clamped to the
  picture, so blocks of the last row reread the last tile row.
* The predictor bytes lie between the distinct source records a search needs over
  the job and the sum over stripes of the records each stripe needs.
* The merged flag changes the range limit and the window count of validation;
  traffic is counted per window as for an unmerged job.
* Reserved descriptor bits have no reason code and are ignored.

Coverage
--------

Line and branch coverage of the RTL is measured in Verilator with
``dv/coverage/run_coverage.sh``. The script builds every testbench named in
``dv/tests.list`` with line coverage, which also counts both arms of every ``if``, every
``case`` item and both sides of every ``?:``. It then runs every test line once with its
seed and plusargs, merges the results and writes ``build/coverage/summary.txt`` (figures
per unit and per file, and the points never reached in the ten weakest files) and
annotated sources in ``build/coverage/annotated``. A unit testbench that has no line in
the list is run once with seed 1, and a ``-G`` override on a test line gets a build of
its own. The script fails when a test does not build or pass, or when line or branch
coverage of ``rtl/`` is below 90%.

A point counts once per source location and is covered when any instance reached it in
any test, so a FIFO branch hit in one FIFO instance is covered for all of them. Only
files under ``rtl/`` count. Verilator's random generator is not the simulator's, so a
seed gives different stimulus in the two. Verilator cannot start a single module from
random state, so a test line that names a module starts the whole testbench from random
values instead.

Exclusions live in ``dv/coverage/exclusions.txt``, one per line: the file, a piece of
the source line in quotes and the reason. Every point on a matching line is dropped.
Matching on text rather than line numbers keeps the entries valid while the RTL
changes, and an entry that no longer matches is listed in the summary. The entries
today are the default arms of state machines, which only an encoding outside the enum
can reach.

Verilator 5.052 does not count the arm of an ``if`` or ``case`` whose body ends in a
``return`` inside a function, so the clamp and saturation functions show arms as missed
that the tests may well reach. These points are left in the figures, so line and branch
coverage are reported low rather than high.

Measured by ``make coverage`` over every test of the list that passed:

=======  =================  =================
Unit     Line               Branch
=======  =================  =================
bip      100.0% (29/29)     100.0% (26/26)
common   100.0% (21/21)     100.0% (36/36)
ctl      99.2% (129/130)    97.0% (159/164)
cur      100.0% (41/41)     100.0% (48/48)
fme      97.9% (188/192)    98.4% (122/124)
ime      100.0% (144/144)   95.8% (92/96)
mvp      100.0% (81/81)     98.9% (176/178)
rdma     100.0% (14/14)     100.0% (40/40)
sched    100.0% (113/113)   100.0% (126/126)
swm      100.0% (87/87)     99.0% (101/102)
wdma     100.0% (24/24)     100.0% (64/64)
Total    99.4% (872/877)    98.6% (990/1004)
=======  =================  =================

A run takes about 13 minutes on 8 cores, 7.5 for the builds and 6 for the tests, which
wait on the five performance tests of nearly 6 minutes each. It uses about 44 CPU
minutes, so 2 cores need about 25 minutes.
