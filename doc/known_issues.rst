Known issues
============

This list holds every test that fails, every target that is not met, every check
that does not run yet and every weakness found by review or reasoning, each with
its reason. The test runner reads the failing-tests section, so a listed test is
reported but does not fail the run.

Failing tests
-------------

- ``top_range_p48_61``: a single-reference job at ±48 by ±24 keeps the array busy 69.8%
  of stripe cycles against the 90% target. The array works 60 cycles per search, but
  the job reads 995 bytes per search (627 of them reference, because the 80-row window
  is read again for every 32-row stripe) and the read port delivers about 13.1 bytes
  per cycle at 300 cycles of latency with 64 bursts, which caps this shape near 79%.
- ``top_range_p40_63``: the same job at ±40 reads the same tile columns and measures
  69.5%.
- ``top_range_p33_64``: the same job at ±33 measures 69.7%.
- ``top_range_b48_62``: the two-reference job at ±48 by ±24 reaches 80.1% busy; it
  needs about 13 bytes per cycle, at the read port's limit, and loses the rest inside
  the stripe.
- ``top_range_merged96_65``: the merged window at ±96 by ±24 reaches 51.7% busy. Each
  stripe start costs about 1,680 cycles more than the steady rate while the read port
  is partly idle, so this loss is in the design's stripe start, not the port.

Targets and checks not met
--------------------------

- ``.ci/run`` took 42 minutes on 8 cores against the half hour it aims at; the
  simulator's tests take 19 minutes and the coverage run 16.

- Full-size synthesis (``make synth``) meets 2080 ps only by the synthesis tool's
  layout estimate, with 45 ps to spare; no static timing with extracted wires has
  been run. The run took 5.5 minutes on a shared machine and gave 1.88 million cells.
- Place and route (``make pnr``), the equivalence check of the routed netlist and the
  gate-level test are not built yet, so the block is not ready for release.
- The window memory's slot-reuse check is bounded (20 cycles). PDR proves two of its
  properties (``slot_by_number``, ``pointers_match_shadow``) without a bound, but
  k-induction at depth 2 with yices and with bitwuzla, and PDR on the two reuse
  properties, were stopped after 25 to 63 minutes without a result.
- The 90% occupancy target is met on the ladder workload (``top_perf_occupancy_45``)
  but not on wide single-window ranges, as the failing ``top_range_*`` tests above
  show.

Deviations
----------

- Three arrays above 4,096 bits are flops, not RAM macros, because every bit is read
  in parallel each cycle: the IME current-block registers (three blocks, 6,144 bits),
  the FME half-pel planes (about 88 kbit in arrays of at most 2,592 bits) and the
  window memory's edge columns (5,120 bits in arrays of 640 bits).

Weaknesses
----------

- The FME filter computes 208 samples per read cycle, more than the 128 planned, and
  is idle 22 of every 64 cycles; it could be time-shared to save area.
- A job boundary costs about 270 cycles at 20 blocks wide (``top_perf_top_41``),
  spent in the next job's first columns waiting for window fills.
- Level C and independent scheduling run at 69 to 73 cycles per search on the top
  rungs. In the first 7 to 12 columns of each stripe, searches wait 90 to 200 cycles
  per column for window fills while all 64 read IDs are busy, and in the last columns
  of a stripe the read IDs are partly idle because the window ring is full. Starting
  the next stripe's fills in those idle cycles would recover part of it; Level C at
  full size is close to the read port's limit at 300 cycles. Neither shape is a
  performance target.
- Searches of one picture on the same reference never share a window, so a job whose
  two lists name the same reference uses two windows.
- wdma keeps at most 16 write bursts waiting for their responses, one record every
  19 cycles at 300 cycles of response latency.
