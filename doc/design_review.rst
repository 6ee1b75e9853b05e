Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each row is a failing case they worked through, the fix the
plan now carries, and the test or run that covers it. "Not yet covered" means no test
in the suite shows the case yet. Rows 14 and 15 came from a second reading of the
plan, and rows 16 to 18 from a reading of the specification and the RTL after the
units were built. Rows 19 to 24 come from the review of next-stripe window fills, and
row 25 from a measurement after it. Rows 26 to 29 come from a review of the rotation
of row 25 that read the plan only. Each was then worked through the RTL, and the fix
column says where the RTL already behaved as proposed. Rows A1 to A5 come from the
review of partition aggregation, which also read the requirements and the plan only.
Rows B1 to B4 come from the review of 10-bit input, which read the requirements, the
plan and the specification and design description of release 1.1. Rows C1 to C5 come
from the review of four references per list, which read the requirements and the whole
plan. Their tests pass on the RTL of release 1.3 (``make test``). Rows D1 to D4 come
from the review of the chroma term in the cost, which read the requirements, the whole
plan and the specification and design description of release 1.3. The chroma engine of
fme and the chroma copy of swm exist as submodules with unit tests but are not yet
wired into the block, so the top-level parts of their rows are not yet covered.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - FME worked one partition level at a time, so each quarter-pel pass waited about
       eight cycles for its half-pel winner. A search took about 96 cycles, 115% of
       480 MHz and 62% occupancy.
     - high
     - Half-pel passes of all four levels (32 cycles), then all quarter-pel passes (32
       cycles); half-pel planes of every level held, with two copies for the 16x16 and
       16x8 levels and one shared copy for the 8x16 and 8x8 levels.
     - ``unit_fme_*`` (64-cycle spacing back to back, asserted); ``top_perf_top_41`` measures 64.0 cycles per search on the top-rung shape
   * - 2
     - 32 read bursts at 300 cycles deliver 6.7 bytes per cycle against about 9.4 needed
       by top-rung pair searches, so the ladder projects above 100% of 480 MHz.
     - high
     - 64 read bursts in flight by default as a configuration field, ID width to match;
       the interface specification states the departure, and the known issues list
       the throughput target as missed at 32.
     - ``unit_rdma_s1`` and ``unit_rdma_32_s3`` (13.1 bytes per cycle at 64 bursts, 6.6 at 32, 300-cycle latency); ``top_perf_top_41`` and ``top_perf_small_44`` at 64 bursts against ``top_perf_top_32_46`` and ``top_perf_small_32_446`` at 32, projected by ``dv/perf/project.py`` (figures in the README's measured results)
   * - 3
     - IME issued the next search's predictor pass before the current refinement; at a
       stripe boundary the next region's slots were held by the current search, so
       IME waited on itself (single-window P at ±24 by ±12, merged P at ±96).
     - high
     - Issue early only when the next region is filled, otherwise refine first; IME
       holds two current blocks and two sets of minima.
     - ``unit_ime_*`` (early pass only when filled, read order and cycle counts, progress assertion); ``top_stripe_boundary_26`` (single-window P at ±24 by ±12, Level C and C+); ``top_cplus_pairing_22`` (merged P at ±96)
   * - 4
     - Pair (P8, B4) with B4's temporal source on P8's own field: the stripe waits for
       rows only it can write, or reads a stale field.
     - high
     - Validation fails a source that is one of the job's own record fields; the
       workload takes B4's temporal predictor from the previous GOP.
     - ``top_own_field_8``, ``top_validation_7`` (each followed by a normal job scored against the model)
   * - 5
     - A merged P job followed directly by a paired B job: the B job claimed slots freed
       by the P ring before its last fill, and both jobs stopped.
     - high
     - Slots of a ring with fills left stay with it; a ring of another layout starts
       filling only after that ring has issued its last fill; ownership per slot.
     - ``top_cplus_pairing_22`` (merged P job directly followed by a paired B job), ``top_layout_change_25`` (chained rings, then four rings on the same windows, then chained again); swm slot-reuse check (bounded, 20 cycles)
   * - 6
     - Ring listing a group top layer first: the lowest unstarted job's producer was not
       yet fetched, its field was taken as complete and stale predictors came back
       with an OK status; a failed producer could leave its consumer waiting.
     - high
     - Producers named by ring offset (-15 to +3); a job starts when its producers have
       started; watermark wait for producers in flight; failure history gives a
       source-failed status.
     - ``top_producer_later_10``, ``top_producer_inflight_11``, ``unit_sched_*`` (start order, watermark stalls)
   * - 7
     - Abort with a record's write address accepted and its data stalled: the data was
       never sent, so abort done hung or the next burst's data landed one record off;
       a valid could also be withdrawn.
     - high
     - Valids held until handshake; data sent for every accepted write address (zero
       strobes if dropped); abort done only when address, last-beat and response
       counts agree.
     - ``top_abort_wstall_20``, ``unit_wdma_*`` (zero strobes, counts agree); rdma burst-tracking proof
   * - 8
     - Window centre far outside the picture (GOP-16 distances, fast pan): no tile of the
       window is fetched and replication has no source row or column.
     - high
     - The centre is clamped so every block column's range and the window rows overlap
       the picture.
     - ``top_far_predictors_6``, ``unit_mvp_*`` (clamps at all four edges, ±128 pans, GOP-16 distances)
   * - 9
     - Read error or abort with searches waiting on slots, fme holding a slot and bip
       holding a list-0 prediction: the next job hangs or averages a stale prediction.
     - high
     - A failed job runs to its end with the data that arrived; abort flushes every unit
       (slots invalidated, bip cleared, tags freed); abort done only when all units
       are idle.
     - ``top_read_error_12``, ``top_abort_inflight_19``, ``top_abort_wstall_20``; ``top_stage_*`` (abort during descriptor, predictor and window fetch, with searches waiting on slots, with bi-prediction in flight, with write data, responses or the completion address held, with jobs queued, idle and twice; SLVERR and DECERR on every read class early, mid and on the last beat; each followed by jobs scored against the model)
   * - 10
     - DECERR on a completion entry write was turned into a job failure whose completion
       failed again, or was counted as a response that moved the index over an old
       entry.
     - medium
     - Errors on descriptor reads and completion writes are faults: no retry, indices
       unchanged, fault register, interrupt, halt until the rings are reinitialized.
     - ``top_desc_read_error_14``, ``top_cmpl_write_error_15``, ``unit_ctl_*``
   * - 11
     - Two 32-bit adds in a stage, lambda times the table sum, and a four-way compare with
       the running minimum in one stage do not fit 2.08 ns at the slow corner.
     - medium
     - One carry-propagate add above about 16 bits per stage, carry-save SAD tree, lambda
       times table precomputed per job, pipelined reduction, multiplies in their own
       stage.
     - ``make synth``: the full design meets 2080 ps at the slow corner with 64 ps to spare by the synthesis tool's layout estimate (release 1.2, 6665be1); ``make pnr``: at release 1.2 every unit meets 2080 ps at both corners with extracted wires, fme by its six pieces (least setup slack 24.4 ps, rdma, slow corner)
   * - 12
     - Ranges of ±33 to ±48 on one window: the region and the fme lag fill the ring, the
       new slot's fill is exposed and the array is about 29% busy.
     - medium
     - Jobs with at most two distinct references and a range above ±32 get chained
       windows.
     - ``top_range_p48_61`` measures 70.8% busy, ``top_range_b48_62`` 79.4% and ``top_range_merged96_65`` 66.4%, against 90%: the fix lifts the single-window case from about 29%, but the target is missed and listed in the known issues (the single-reference shape is bound by the read port)
   * - 13
     - The 85% target leaves under three cycles per top-rung search for stripe starts,
       bip handoff and level switches.
     - medium
     - Every fme cycle budgeted within 64 per search; stripe-start fills prefetched
       during the previous stripe's last columns.
     - ``top_perf_top_41`` reports 64.0 cycles per search, 11.5 cycles per stripe and 2.0 per job separately; projected load 81.8% of 480 MHz
   * - 14
     - Sixteen jobs fill the completion ring while the interrupt handler is late; job 17
       overwrites entry 0 and job 1's status is lost, because the plan had no read index
       from software.
     - high
     - CMPL_CONS written by software; the block holds the next entry while the ring is
       full and shows COMPLETION_FULL.
     - ``top_cmpl_ring_full_17``, ``unit_ctl_*``
   * - 15
     - Entry 0 (layer 1) names entry 1 as its spatial producer and entry 1 (layer 0) names
       entry 0 as its temporal producer; both offsets are in bounds, neither starts, and
       the engine stops with no error.
     - high
     - Validation also fails a negative offset naming an entry of the same group whose
       layer is not lower (reason 12).
     - ``top_mutual_producers_9``, ``unit_ctl_*``
   * - 16
     - Entry p (group 1, layer 2) names p+2 (+2, group 1, layer 0) across p+1 of group 2.
       Validation passed it, but the start rule only looks at the unbroken run of the
       oldest group, so nothing started.
     - high
     - A group is an unbroken run of equal group fields; ctl compares run numbers, and
       p fails with reason 12.
     - ``top_order_groups_101``, ``top_order_history_102``, ``unit_ctl_*``, ``model_self_test``
   * - 17
     - p (layer 2) names p+1 (+1) and p+1 (layer 1) names p+4 (+3). p waits for p+1,
       p+1 waits for p+4, and p+4 is fetched only after p completes, so the four-job
       table never moves.
     - high
     - When the table is full, no job is in flight and none can start, the oldest job
       fails with reason 12 and its consumers report source failed.
     - ``top_order_full_table_103``, ``top_order_wait_104``, ``unit_ctl_*``, ``model_self_test``
   * - 18
     - A producer named by a positive offset completes after its consumer in ring
       order, so a read error late in the producer came after the consumer's entry was
       written with an OK status.
     - medium
     - The consumer's entry waits until every such producer has finished.
     - ``top_order_late_error_105`` and ``_106``, ``unit_ctl_*``
   * - 19
     - Urgent or ahead was fixed when a fill started. Fills of the next stripe queued
       as ahead kept the 32-burst cap and the low priority after that stripe became the
       oldest, so its first columns waited behind its later columns (merged ±96, 20
       blocks wide). With one-block-wide pictures the stripe after next was read before
       the next one.
     - medium
     - A fill in the ahead generator is promoted once no active ring holds an earlier
       stripe. Its reads are no longer marked or counted, and it goes before the urgent
       generator unless that one works on an earlier stripe.
     - ``unit_swm_*`` (no marked read of the newer stripe after the older stripe's last
       read; older stripe's reads all first); assertions ``promotion_kept`` and
       ``urgent_reads_first`` in every swm test; ``top_range_merged96_65`` measures
   * - 20
     - The worked example claimed stripe 1's first 13 columns are filled when stripe 0
       ends. At 64-cycle searches a merged ±96 stripe needs 20 bytes per cycle against
       13.1, so only about two columns come in early. One reference at ±48 by ±24 and
       Level C at ±48 are port-bound and never had a window-space wait.
     - medium
     - The example carries the port budget and the search length it assumes, and the
       plan claims the gain only for shapes whose reads fit the port. The port-bound
       shapes stay on the known-issues list for the occupancy target.
     - ``top_range_p48_61``, ``_p40_63``, ``_p33_64``, ``top_range_merged96_65``,
       ``top_perf_top_*`` measure before and after
   * - 21
     - A one-block-high job whose producer is the job before it (ladder order) cannot
       overlap its fills with that job's stripe, because its stripe request waits for
       the producer's row writes. The plan said the overlap happens between jobs.
     - low
     - None in the design. The plan states the limit.
     - ``top_one_block_4`` runs the case; the boundary gap is not measured
   * - 22
     - A read presented by either generator when abort rises would be held until rdma
       takes it, but rdma takes nothing during abort, so swm never went idle and the
       abort never ended.
     - low
     - A presented read is withdrawn while abort is high, and the generators are
       flushed with the queues.
     - ``unit_swm_*`` (abort with reads in flight, ``quiet_in_abort``),
       ``top_stage_abort_fill_55`` and ``_56``, ``top_abort_inflight_19``
   * - 23
     - The reason given for the stripe number never wrapping was false: a command
       loaded into a ring register holds no slot until its first fill starts.
     - low
     - The bound is argued from load order and release order: every stripe between the
       oldest and the newest holds a slot or sits in a ring register, so the span stays
       below 40. Stripe numbers are 7 bits and compared modulo 128.
     - Assertion ``stripe_span_small`` in every swm test
   * - 24
     - Read literally, the last search of a stripe released only the fills below its
       last column. The leftover slot would block a later layout on the same windows
       for ever (two unchained windows, then a merged job on the same set).
     - low
     - The plan states that the last search releases up to and including the last
       column (``release_seq = seq_right + 1``), as sched does.
     - ``unit_sched_*`` (release number of every search), ``top_layout_change_25``
   * - 25
     - Alternating window sets help only walks of at most two windows. Most jobs of the
       ladder's top rungs pair three windows (``top_perf_top_c_42``, Level C, stayed at
       72.6 cycles per search with alternation), so the next stripe still shared every
       ring with the current one.
     - medium
     - The rings rotate: each stripe starts on the ring after the previous stripe's
       last one, so a three-window walk leaves one ring to the next stripe's first
       window, and one- and two-window walks get the free rings as before.
     - ``unit_sched_*`` (ring of every window command), ``top_perf_top_c_42`` and
       ``top_perf_top_41`` measure
   * - 26
     - The plan tied the layout wait to a ring: a command waited until a ring of the
       other layout had started its last fill. That ring's register can meanwhile take
       a later command, which in turn waits for the first one. One-stripe jobs of one
       window, three windows, one chained window and three windows, or of one chained,
       four unchained and two chained windows, would deadlock.
     - high
     - None in the RTL, where the wait was already per command. swm takes a command
       only when its ring register is empty and no ring with fills still to start
       shares its windows, and it takes commands in order, so a waiting command holds
       back every later one and only ever waits for an earlier stripe. This equals a
       per-window record of the last command's stripe, with nothing to clear on abort
       beyond the ring registers. The plan now states the rule per command.
     - ``unit_swm_*`` (both orders at the review's placements and at every pointer
       value, releases in stripe order, run to the end); assertions
       ``command_waits_on_earlier`` and ``ring_start_progress`` in every swm test;
       ``unit_sched_*`` (directed jobs in both orders); ``top_hang_*``
   * - 27
     - The pointer after a chained stripe was not defined. Read literally, a chained
       stripe on ring 2 would be followed by ring 3, its own second window.
     - low
     - None in the RTL, which already moves the pointer to ``first + 2m`` after m
       chained windows and starts a chained walk on the first even ring at or after the
       pointer. The plan states the rule, and that a chained stripe after a two-window
       stripe on rings 1 and 2 shares window 1 with it.
     - ``unit_sched_*`` (ring of every window command against the testbench's own
       rotation, chained stripes after an odd ring counted), ``top_layout_change_25``
   * - 28
     - With one-window walks, stripes t+1 and t+2 could both wait on free rings and
       take turns in the ahead queue, so the next stripe's first columns were read
       after columns of the stripe after it.
     - low
     - swm lets only the rings of the next stripe (every earlier active ring urgent)
       start fills ahead. Stripe t+2 starts once t has started its last fill.
     - ``unit_swm_*`` (one-window stripes on rings 0, 1 and 2 with the oldest held:
       every read of the third stripe after the last of the second; this check fails on
       the RTL before the fix); assertion ``ahead_fills_of_next_stripe``;
       ``top_perf_top_41`` and ``top_range_merged96_65`` measure
   * - 29
     - The plan did not say how the walker gets each stripe's rings and base sequence
       numbers while the window stage, with the pointer and fill counters, runs up to
       two stripes ahead.
     - low
     - None in the RTL. The window stage sends, with each stripe, the ring and base
       sequence number of every search through a two-entry queue that the walker pops
       and abort flushes. The plan states this.
     - ``unit_sched_*`` (window and sequence numbers of every search against the
       command that filled its columns)
   * - A1
     - At 3840x2160 bh is 135, so the last block (4a + 3, 135) of area row 33 is never
       walked. Keyed to it, 60 area records per search were never written and the
       completion waited for ever. The same happened at a width with bw not a multiple
       of four.
     - high
     - Every close and record write is keyed to the last walked block of its area,
       (min(4a + 3, bw - 1), min(4r + 3, bh - 1)). An area with no bottom stripe is
       written at its top stripe's close.
     - ``top_agg_tall_208`` (2160 rows, bh of 135, 7, 11 and 3), ``top_agg_widths_209``
       (bw mod 4 of 1, 2 and 3, and 992 columns), ``unit_agg_*`` (every residue of bw and
       bh); each with a cycle watchdog and every record scored against a model
   * - A2
     - Area records share the write ID, so the in-order response counter moved a
       watermark before the block record it stood for was written. The next job's
       predictor fetch read a stale record, and cost sums would have added area costs.
     - high
     - wdma tags every write as block or area. Watermarks and cost sums take block
       records only, and a job is done after the responses of its last block record and
       its last area record.
     - ``top_agg_chain_210`` (consumer overlapping its producer's last columns, producer
       fields pre-filled with far vectors), cost sums checked in every completion of the
       ``top_agg_*`` tests, ``unit_wdma_*`` (area and block records mixed, assertion that
       only block responses move a watermark)
   * - A3
     - Edge validity was ambiguous. At 1080 rows block row 67 is partly replicated, so
       "exists" could differ between model and RTL, and a 32x64 left at bw = 62 has its
       blocks but no 64x32 top list.
     - high
     - A block exists when bx < bw and by < bh. 64x64 and the 32x64 halves are valid
       only with a valid 64x32 top, because their carried list is empty without it.
     - ``top_agg_heights_207`` (1080 and 540 rows), ``top_agg_widths_209`` (992 columns),
       ``tb_wme_model`` (right and bottom edge case, checked against the Python
       cross-check)
   * - A4
     - A single-reference job with refinements back to back streams block (1, 1)'s vector
       (0, 0) a cycle after block (1, 0)'s, so the map bank was read before (1, 0)'s sum
       was written and its SAD was lost.
     - high
     - Each map bank forwards the writes still in its read-modify-write pipeline to a read
       of the same word, with no gap inserted.
     - ``unit_agg_*`` (back-to-back passes of one search at full rate, single-vector and
       empty intersections), ``top_agg_regions_206`` (regions offset by 2rx and 2ry, valid
       bits predicted by the test's own calculation)
   * - A5
     - The bottom stripe needed the top stripe's cost predictors and finished top results,
       which were neither carried nor budgeted, and map banks of 307 words were too
       shallow for a 25 by 49 region, which needs 343.
     - medium
     - The carried entry holds what the bottom stripe needs to cost the list and the
       finished top results, and map banks have 343 words.
     - ``top_agg_full_205`` (full search at ±24 by ±12 and ±12 by ±24), ``unit_agg_*``
       (1,225-candidate regions), synthesis of ``wme_agg`` with its RAM bits reported in
       ``syn/layout/README.rst``
   * - B1
     - Widening the area cost fields from 21 to 23 bits moved partition 1's cost from
       bits 309 to 329 to bits 311 to 333 and the valid bits from 477 to 485 to 495 to
       503, so an 8-bit aggregating job's area record changed and release 1.1 software
       and tests broke.
     - medium
     - Every release 1.1 field stays where it is. Bits 22:21 of area partition p's cost
       go to bits 486 + 2p + 1 : 486 + 2p, which are zero for every 8-bit job because an
       8-bit 64x64 cost stays below 2^21.
     - every ``top_agg_*`` test unchanged, ``top_depth_agg_area_309`` (10-bit white
       against black, cost bits 22:21 of 1 and 2 checked against the test's own sums),
       ``model_self_test`` (costs of 4,320,736 and 2,225,632), ``unit_agg_*`` (bits
       511:486 of every 8-bit record zero)
   * - B2
     - A 10-bit job directly followed by an 8-bit job: fme accepts the 8-bit job's first
       search while the 10-bit job's last pass runs, and a clip taken from a job-level or
       trailing setting clips 287 to nothing (8-bit edge 0, 0, 255, 255, 255, 255 with
       the reset filter) or 800 to 255 the other way.
     - medium
     - The depth travels with every search from sched. fme takes it with the search's
       geometry at accept and carries it in every window read's tag through the filter,
       and the specification makes the clip a property of the search.
     - ``top_depth_mixed_310`` (six jobs of depths 8, 10, 10, 8, 10, 8 behind one doorbell,
       each next job's first read ahead of the previous job's last record, clips at both
       limits at both depths), ``unit_fme_depth_s4`` and ``unit_fme_*`` (searches of both
       depths back to back at 64 cycles, with the depth taken from the other buffer's
       search as a planted fault caught), sched's assertions that every search carries
       its job's depth
   * - B3
     - The specification's 19-bit horizontal filter sum wraps at 10 bits: eight taps of
       127 on samples of 1023 give 1,039,368 (21 bits), which wraps to -9,208 and clips
       to 0 instead of 1015, and the diagonal sum reaches 1,072,693,248 (31 bits, 32
       with its rounding term).
     - low
     - The specification states the 10-bit widths (21 bits with sign, 31 and 32). fme's
       trees take one partial product per tap bit, so the operands widen and their
       number and the five compressor levels stay.
     - ``unit_fme_*`` (taps of 127 and -128 on flat pictures of 1023 at shifts 9 to 15),
       ``top_depth_filter_clip_304``, ``model_self_test`` (the example of the
       specification); ``make pnr UNIT=wme_fme``: the 10-bit fme, laid out whole,
       met 2080 ps at both corners (20.6 ps to spare at the slow corner) at 22.6 GB
       of router memory; it is now laid out by six pieces, which all meet both corners
       (``syn/layout``)
   * - B4
     - Ten-bit 8-pixel words are 80 bits, so the IME copy's 64 one-macro banks become 96
       to 128 macros, not a quarter more, and the FME copy grows likewise.
     - low
     - The low bits sit in banks of their own, 32 samples per 64-bit word, two banks per
       row bank, and the synthesis report gives both copies' macro count and area.
     - ``make synth`` (``syn/area_report.py``): IME copy 64 macros and 81,920 bits of
       low banks in flops, FME copy 80 macros; ``unit_swm_*``; ``make pnr UNIT=wme_swm``: routed with
       no DRC fault and meets 2080 ps at both corners (48.1 ps to spare at the slow
       corner) since ime's window read request is timed as a register output;
       ``make equiv UNIT=wme_swm`` proves it against the RTL
   * - C1
     - Passes packed by reference index read a reference again in every pass. A B
       picture with list 0 {P0, P-8, P8, P16} and list 1 {P8, P16, P0, P-8} took two
       passes over the same four pictures, 8 window reads per stripe instead of 4, and
       the pair (B1, B3) with two references per list read P0 and B4 twice, 7 window
       reads for 5 references, against the read-once rule.
     - high
     - One window per distinct reference within a pass, also within one picture for
       jobs with further references. A pass holds up to four windows and eight
       searches (four with aggregation) and is planned first fit over the index
       groups. The read-once rule holds whenever the job fits one pass; the other
       cases are a stated departure with worked figures in the specification.
     - ``top_refs_b_four_503`` (one pass, every reference tile once per stripe, each
       current block once), ``top_refs_pair_five_507`` and
       ``top_refs_pair_five_unpaired_508`` (the specification's plans and tile counts
       for the five-reference pair), ``top_refs_b_eight_504``; tile bursts counted per
       picture at the AXI port against the test's own figures
   * - C2
     - At most four passes was false. A merged pair with pairing clear and four
       references per list over eight pictures needs four passes per picture, eight
       in all, so a pass index sized for four wraps, and the last-pass watermark or
       the passes after the fourth go wrong.
     - high
     - At most eight passes, with every pass index sized for it.
     - ``top_refs_merged_pair_eight_510`` (the eight-pass job and a consumer of the
       field of its first search, whose first source read must follow the write
       responses of the top rows of pass 7), ``top_refs_pass_counts_521`` (three to
       seven passes)
   * - C3
     - agg freed its state per job, so a second pass with four more searches found no
       free state: back-pressure on ime that cannot clear, or dropped SADs.
     - high
     - A pass holds at most four searches with aggregation, and agg keeps its state by
       the search's member, its place in the pass. Every pass walks the stripes from the
       top, so each member's state is written before it is read and a later pass finds
       it free with no clearing, as a later job does.
     - ``top_refs_agg_passes_511`` (the four-over-four B picture with aggregation in
       two passes, every area record of every search scored against the model, under
       the cycle watchdog), ``top_refs_random_531`` and ``top_refs_random_532``
   * - C4
     - Storage did not close. Sixteen parameter sets of four queued jobs are about
       11.8 kbit of flops, wdma needs three sets of sums at once, and the pass plan of
       a merged job depends on the table's addresses rather than on the descriptor.
     - medium
     - A job summary with the pass plan in flops, parameter sets behind the RAM
       wrapper, wdma sized for three sets of sums, and the plan made at fetch.
     - ``top_refs_merged_b_509`` (merged B pictures whose lists pack into one pass and
       into two, with their tile counts); the storage itself is for synthesis of ctl
       and wdma, which no test here covers
   * - C5
     - A P job with a list-1 count in word 30 and table address 0 read the table
       first, got DECERR and became a block fault, although the descriptor itself
       fails validation.
     - medium
     - Word 30 is checked against the descriptor before any table read, and a failing
       count completes as invalid with no table read.
     - ``top_refs_validation_519`` (that job with DECERR at address 0 gives reason 15
       and no read at the table address, and the next job runs; the other two forms
       of reason 15 likewise)
   * - D1
     - 68 chroma candidate-levels at 136 samples a cycle left no slack. The half pass
       needs 9 per 8-cycle level slot (144 a cycle), and bip's 16x16 chroma prediction
       at the final vector, e.g. integer best (5, -3), half best (22, -10), final
       (21, -11), is known only after the quarter comparisons, so filtering it again
       made 69 levels and 65 cycles a search.
     - high
     - Chroma lanes of 128 plus 16 samples a cycle: the wide lane takes one
       candidate-level a cycle, the narrow lane the integer best of each level and the
       prediction at the final vector in the quarter pass's spare capacity. The
       schedule is in the design description (Chroma engine).
     - ``unit_fme_chroma_s1``, ``_s2``, ``_r7`` and ``_flush_s3`` (64 searches each at
       full rate with chroma on, 64 cycles apart, every term and prediction checked at
       its cycle against the testbench's own filter). Not yet covered: bi-prediction
       with chroma scored against the model, and the top-rung performance runs, which
       need the engine wired into fme
   * - D2
     - The chroma filter was sized like luma's, but chroma has no shared planes. Every
       candidate has its own phase pair, each horizontal phase needs its own sums over
       the partition's rows plus margin, and the quarter phases depend on the
       chroma-inclusive half best, so nothing can be filtered early.
     - medium
     - A horizontal stage of three planes per slot and per-candidate vertical filters
       in the chroma engine, a submodule of its own, synthesized alone before it is
       wired in.
     - Synthesis of ``wme_fme_chroma`` alone at 2080 ps (design description, Chroma
       engine): 656,580 cells, 91,906 um2, 37 ps to spare by the estimate. Not yet
       covered: make pnr and make equiv of fme's pieces with chroma
   * - D3
     - 10-bit chroma needs more bytes a cycle for a 64-cycle top-rung pair search than
       the 16 that the 128-bit read bus carries, so the 10-bit ladder with chroma on
       every rung cannot run at 60 pictures a second.
     - medium
     - The interface specification (Throughput with chroma) names the bus as the bound
       for 10-bit chroma and the bursts for 8-bit, recomputed from the traffic rules
       without the predictor and descriptor bytes that chroma does not add: 13.7 and
       17.3 bytes a cycle, at least 69.2 cycles a search at 10 bits at the bus bound and
       84.6 at the burst bound, 103.2% of 480 MHz for that ladder, with guidance for
       software on which rungs carry the term.
     - Not yet covered: the top-rung and ladder performance runs with chroma on at 8
       and 10 bits
   * - D4
     - "41 rows or 65 pairs" never occurs. Window columns are whole tile columns (8
       pairs a slot), and a window starts on an odd luma row only when Ry is odd, so
       at most 23, 78 luma rows and 40 chroma rows. Banks for 41 by 65 would waste a row
       bank and break one chroma tile per slot.
     - low
     - The chroma copy is exactly 40 rows by 64 pairs per window (128 merged), in five
       row banks by row mod 5.
     - ``unit_swm_chroma_s1``, ``_s2`` and ``_r7`` (fills at odd Ry 23 and even Ry 24,
       Level C and C+, chained windows, every pair of every read checked). Not yet
       covered: a top-level test at odd Ry with chroma
