Known issues
============

This list holds every test that fails, every target that is not met, every check
that does not run yet and every weakness found by review or reasoning, each with
its reason. The test runner reads the failing-tests section, so a listed test is
reported but does not fail the run.

Failing tests
-------------

- ``mutant_m18``: survives its test; equal to the original by reasoning (at the
  replication column both arms select the same pixel), but the equivalence checker
  did not finish on wme_cur within the session, and the two waivers are taken.
- ``mutant_m29``: survives its test; equal to the original by reasoning (a row limit
  of 15 is replaced by 15), with the same equivalence run unfinished.

Targets and checks not met
--------------------------

- Full-size synthesis (``make synth``) meets 2080 ps only by the synthesis tool's
  layout estimate, with 14 ps to spare; no static timing with extracted wires has
  been run. The first attempt ran out of memory while other jobs shared the machine;
  the second took 3.5 minutes and 1.9 million cells.
- Place and route (``make pnr``), the equivalence check of the routed netlist and the
  gate-level test are not built yet, so the block is not ready for release.
- The window memory's slot-reuse check is bounded (20 cycles); its unbounded proof
  did not finish within 18 minutes.
- Occupancy on a ±48 single-reference job with chained windows has no measurement
  test yet.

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
- A job boundary costs about 3,400 cycles at 20 blocks wide, because the next job's
  first-stripe predictor reads are not overlapped with the previous job's last
  searches. Projected to the full ladder this is under 1% of the load.
- Level C and independent scheduling run at 69 to 73 cycles per search on the top
  rungs, because current-block reads wait behind window fills for read IDs. Neither
  shape is a performance target.
- Searches of one picture on the same reference never share a window, so a job whose
  two lists name the same reference uses two windows.
- wdma keeps at most 16 write bursts waiting for their responses, one record every
  19 cycles at 300 cycles of response latency.
