Known issues
============

This list holds every test that fails, every target that is not met, every check
that does not run yet and every weakness found by review or reasoning, each with
its reason. The test runner reads the failing-tests section, so a listed test is
reported but does not fail the run.

Failing tests
-------------

The occupancy target (SAD array busy at least 90% of stripe cycles, at 300-cycle
read latency with random write backpressure) is missed by the wide single-window
shapes below. Each test prints the read port's bound next to its figure: the bytes
the job reads per search at the AXI port, at the 13.1 bytes per cycle that
``unit_rdma_s1`` measures at 64 bursts, set against the array's cycles per search.
Next-stripe fills (window sets, ring rotation, fills ahead) were the first and
second attempts at these shapes, and the figures below are the best of them.

- ``top_range_p48_61``: a single-reference job at ±48 by ±24 keeps the array busy 70.8%
  of stripe cycles (69.8% before next-stripe fills) against a read-port bound of
  79.0%. The job reads about 995 bytes per search, 627 of them reference, because the
  80-row window is read again for every 32-row stripe, and the chained ring is full
  at every stripe start, so the next stripe gains little space to fill ahead.
- ``top_range_p40_63``: the same job at ±40 reads the same tile columns and measures
  70.8% against the same bound.
- ``top_range_p33_64``: the same job at ±33 measures 70.9%.
- ``top_range_b48_62``: the two-reference job at ±48 by ±24 (two chained windows,
  all four windows in use) reaches 79.4% busy against a bound of 90.5%. Its rings are
  shared from stripe to stripe, so fills ahead only start as slots are released, and
  the shared plane copy of the fractional search holds each window slot about 29
  cycles longer (80.4% with the earlier fractional search, 80.1% with every plane
  doubled).
- ``top_fill_b40_139``: the same shape at ±40 by ±24 reaches 79.9% against 90.5%. It
  reads 868 bytes per search, 66.3 port cycles against 60 array cycles.
- ``top_fill_b33_140``: the same shape at ±33 by ±24 reaches 79.5% against 90.5%.
- ``top_range_merged96_65``: the merged window at ±96 by ±24 reaches 66.4% busy
  (51.7% before next-stripe fills) against a bound of 79.0%. The next stripe fills
  the other window set ahead, but only about two of the 13 columns it needs arrive
  before the current stripe ends, because the current stripe's own reads already
  use the port.

The twelve top-level tests of the chroma term below fail because the RTL does not
implement the term yet (see Features not yet built). Each runs to its end and fails
on the scoreboard's comparison with the reference model, never on the watchdog. They
have never passed, so their expected values have been checked only against the
model and the tests' own independent checks.

- ``top_chroma_weights_602``: block record costs, fractional vectors and completion
  sums lack the term, and bit 490 reads zero.
- ``top_chroma_filter_603``: records differ under the reset and the programmed filters,
  bit 490 reads zero, and CHROMA_TAPS and CHROMA_CTRL read as unmapped offsets.
- ``top_chroma_edges_604``: record costs and vectors differ, bit 490 reads zero, and
  RD_REF and RD_CUR lack the chroma bytes.
- ``top_chroma_odd_ry_605``: record costs differ at Ry 23, and RD_REF and RD_CUR lack
  the chroma bytes.
- ``top_chroma_modes_606``: record costs differ in Level C and C+, pairing and merged
  jobs, and RD_REF and RD_CUR lack the chroma bytes.
- ``top_chroma_bi_607``: record costs, bi costs and the table entries' sums lack the
  term.
- ``top_chroma_agg_608``: block records differ and bit 490 reads zero, while the area
  records match the model.
- ``top_chroma_mixed_609``: the jobs with a weight above zero differ in records and
  byte counters, while the luma jobs between them match.
- ``top_chroma_flat_610``: the costs lack the constant chroma term and bit 490 reads
  zero.
- ``top_chroma_errors_611``: no chroma burst is read, so the read errors are never hit
  (status 0x01 instead of 0x05), no chroma read comes before the abort, and the
  records after it differ.
- ``top_chroma_validation_612``: reason 16 is not given, and the jobs that should be
  invalid write records.
- ``top_chroma_traffic_613``: no chroma tile of a reference or current picture is read,
  so RD_REF and RD_CUR fall short and the records differ.

Targets and checks not met
--------------------------

- The block does not meet the required 32 outstanding read bursts and the throughput
  target together. The default build keeps 64 bursts, with which the ladder projects
  to 81.8% of 480 MHz. With 32 (``Cfg.ReadBursts``) the top rungs take 103.5 cycles
  per search (``top_perf_top_32_46``) and 960x540 326.0 (``top_perf_small_32_446``),
  which projects the ladder to 588.2 Mcycles/s, 122.5% of 480 MHz against at most 85%
  (``make regress``). The top rungs read 617.1 bytes per search at the port, and 32
  bursts at 300 cycles of latency carry 6.6 bytes per cycle (``unit_rdma_32_s3``), so
  a top-rung search cannot take fewer than 93.5 cycles. At 32 bursts the target needs
  about 67 cycles per search on the top rungs, which is at most about 440 bytes per
  search at the port, 28% fewer than the block reads. The projection reports this
  miss and does not fail on it.

- ``.ci/run`` misses its 40 minutes on 2 cores after two attempts. On 23a4c10, with the
  chroma submodules, their tests and mutants, a fresh clone with an empty HOME passed
  every target on 2 cores (``taskset -c 0,1``) in 46 minutes 40 seconds with 5,588 CPU
  seconds, 2,318 of them in the 122 tests of the test target, and on 6 cores in 15
  minutes 34 seconds. The best figure came before them. On 96ff513 a fresh
  clone with an empty HOME passed every target on 2 cores (``taskset -c 0,1``) in 42
  minutes 37 seconds with 5,104 CPU seconds, 2,156 of them in the 115 tests of the
  test target. The run is bound by its CPU time, so a machine 2.5 times slower per
  core would need about 107 minutes, inside the 120-minute limit but with less room
  than planned. The first attempt failed because ``tb_wme_top``'s coverage build
  reached its 15-minute limit with one job slot; the build now compiles outside the
  slots. The split of swm's bounded check into shorter tasks is not in this run.
- No mutant row covers the read-address register that the window memory's flop arrays
  gained last (``RegisterAddress`` of the 1R1W wrapper); the swm unit tests and the
  top-level tests run through it. A draw over the lines that 4a344de changed in the
  wrapper and in wme_swm_copy found none that takes a fault of the fixed operator list
  (see the mutant notes), so no row was added.
- The whole design is timed with routed wires unit by unit only. The units and the
  six pieces of fme meet setup at both corners (``syn/layout``) against port
  budgets that leave 100 ps between units for the chip's own wires, which no run has
  checked. The whole design is timed only by the synthesis tool's estimate (``make
  synth``).
- The 90% occupancy target is met on the ladder workload (``top_perf_occupancy_45``,
  93.6%) and on top-rung Level C+ and unpaired jobs, but not on the wide single-window
  ranges above, and not on top-rung Level C jobs (``top_perf_top_c_42``: 83.7% busy,
  72.1 cycles per search, read-port bound 92.8%). Level C pairs three windows in most
  jobs, so the ring rotation leaves only one ring to the next stripe.
- At 10 bits the top-rung Level C and unpaired jobs are port bound: Level C takes 87.6
  cycles per search with the array 68.8% busy against a read-port bound of 76.5%
  (``top_perf_top_c10_314``, 1,027 bytes per search), and unpaired jobs 77.0 cycles at
  77.0% busy against 85.7% (``top_perf_top_nopair10_315``). Both are below the 90%
  occupancy target, which the 10-bit ladder workload meets (92.4%).
- The window memory's slot-reuse check is bounded (20 cycles). PDR proves two of its
  properties (``slot_by_number``, ``pointers_match_shadow``) without a bound, but
  k-induction at depth 2 with yices and with bitwuzla, and PDR on the two reuse
  properties, were stopped after 25 to 63 minutes without a result.

Features not yet built
----------------------

- The chroma term in the cost (interface specification, Chroma term in the cost) is
  specified and in the reference model, and two of its parts exist as submodules with
  unit tests: fme's chroma engine (``wme_fme_chroma``, in fme's file list but not
  instantiated) and swm's chroma copy (``wme_swm_chroma``, in ``rtl/swm/chroma.f``).
  Neither is wired into the block. ctl (descriptor field, chroma filter registers,
  reason 16), sched (chroma setting with fill and block commands), swm's fill of chroma
  tiles and the joint slot-valid rule, cur's chroma blocks, fme's select (the term in its
  compare, nine cycles deeper), bip's chroma average and wdma's record bit are not
  built. The block ignores word 30 bits 13:8 and reports ID 0x574D0103. Neither
  submodule has been laid out or proved. Mutant rows m97 to m106 cover their lines in
  the submodules' unit tests.

Checks run only at a release
----------------------------

``.ci/run`` has to pass within 120 minutes on 2 cores of a machine up to 2.5 times
slower per core than the build machine, and the full suite needs about four hours
there. So the following run only in ``make regress`` at each release sign-off, and a
fault that only they see is found at the release rather than at the landing:

- the top-level tests that the per-landing list leaves out, which reach no line,
  branch or cover point that its tests do not reach;
- the performance runs beyond the 8-bit ladder (10-bit ladder, aggregation, further
  references and 32 bursts), whose figures the README takes from ``make regress``;
- the range and occupancy shapes of the failing-tests section above, and the
  top-level runs at 32 read bursts;
- coverage in Verilator over the full list, and the check of the per-landing list
  against it;
- the four proved mutant rows (m18, m29, m30 and m77), which take 940 CPU seconds
  together and m77 up to 5.8 GB.

Every unit test, formal job and the other 84 mutant rows run at every landing.

Deviations
----------

- Three arrays above 4,096 bits are flops, not RAM macros, because every bit is read
  in parallel each cycle: the IME current-block registers (three blocks, 7,680 bits),
  the FME half-pel planes (78,840 bits in arrays of at most 3,240 bits) and the
  window memory's edge columns (6,400 bits in arrays of 800 bits).

Weaknesses
----------

- ``top_perf_top_32_46`` (32 read bursts) went from 101.0 to 103.5 cycles per search
  with next-stripe fills, the double-buffered cost table and the new fractional
  search; which change costs the 2.5 cycles has not been isolated. The read-port bound
  that its log prints uses the 64-burst rate, and the projection works it out again at
  the 6.6 bytes per cycle of ``unit_rdma_32_s3`` (64.2%). The projection tells a
  32-burst log by its list name alone (``_32_`` before the seed).
- fme's chroma engine, synthesized alone, meets 2080 ps with 37 ps to spare only by
  the synthesis tool's layout estimate. The same tool's timing report without that
  estimate gives -178 ps, in the horizontal stage from ``hor_level_q`` into the
  planes, and the engine has not been laid out.
- ime reloads a lambda-table bank only after every result of the job before last has
  left it, so a job of one or two searches can still wait up to the 66-cycle load.
- The layout-wait deadlock that the review of the ring rotation predicted (design
  review row 26) was never reproduced: the RTL ties the wait to the command, and the
  ``top_hang_*`` tests pass on the RTL before and after the change. No test shows
  that they would catch a wait tied to the ring.
- In a job with one reference per list, searches of one picture on the same reference
  never share a window, so such a job whose two lists name the same reference uses two
  windows. A job with further references takes one window per distinct reference within
  a pass, also for searches of one picture (interface specification, Windows of a pass).
- wdma keeps at most 16 write bursts waiting for their responses, one record every
  19 cycles at 300 cycles of response latency.
- ``make pnr UNIT=wme_fme`` lays out fme as six pieces, one after another; the
  largest peak was 9.1 GB (``wme_fme_sad_top``), against 22.6 GB for fme laid out whole
  in the first layouts of this release. fme is proved by the same pieces, each against
  its RTL with the same submodules as boxes, not as one netlist; the whole unit is
  joined only by fme's and sad's RTL.
- agg's order and data queues keep ready high at the smallest regions of every
  width residue in the unit testbench, and ``top_signoff_agg_rate_401`` measures 64.0
  cycles per search with aggregation off and on at 5 and 9 blocks wide. At the top
  level passes come 64 cycles apart, so that test would not have shown the earlier
  drop either. Passes without a predictor, at one pass a cycle, or runs of one- or
  two-block jobs could still drop ready; no test runs them.
- The window memory's low banks of the IME copy are 81,920 bits of flops (64 arrays of
  40 by 32 bits, below the wrapper's 4,096-bit limit each), 85,192 registers and 42,454
  um2 of the copy's registers and macros in ``make synth``. Register files would take
  about 18,000 um2 for them but add 64 macros to the 144 of swm, whose layout is
  already the hardest to route. The FME copy's low banks use
  only half the width of their 32 register files, because the wrapper has no write mask.
- fme grew with 10-bit samples to 1.16 million cells after synthesis (134,583
  registers), which is why it is laid out and proved by pieces.
- The per-landing list is chosen from the coverage run of one ``make regress``
  (its header names the commit), so a change to the RTL or the tests between releases
  can make a test outside it the only one to reach a point. ``.ci/run`` would then
  measure lower figures, and fail if a cover point went unhit, and the check of the
  next ``make regress`` fails until ``make landing-list`` is run on its coverage. That
  check replaces the list of repeated tests that had been chosen once on af7b9a1
  and never checked again.
- agg reports idle while areas wait for the beats of a later stripe, because nothing
  more happens without new beats and an abort clears them. The unit testbench cannot
  see when the last map write or the top stripe's carried-entry write ends, so an idle
  raised a few cycles early there would not be caught.
- ime's SAD beat is registered, so a beat can be valid in the first cycle of an abort,
  as its result can. agg drops every beat while the abort is high.
- The scoreboard's check for a second write of a record counts writes against the jobs
  registered for the address. Where two jobs share a record field, a duplicate can be
  charged to the later job, and a duplicate of one job together with a lost write of
  the other would cancel out. Tests that queue expected records by hand get no such
  check.
- The testbench writes zeros into the tile samples past the right edge of a 10-bit
  picture's planes, so a design that wrongly read them would often go unnoticed; the
  8-bit tests of release 1.0 fill them with 0x00 and 0xFF (``cover_stride``), the
  10-bit tests do not.
- The testbench's ``env.reset()`` resets the model's chroma filter image but not its luma
  filter image, so a test that programmed the luma filter, reset the block and then ran
  a job on the reset filter would be scored against the old taps. No test does that.
- The 10-bit clip cover points are counted from the testbench's own filter sums behind
  the reported fractional vectors, because the model does not report clipping.

