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

Jobs with further references (More references per list in the interface
specification) go through the same code search by search. The model reads the search
table only when a ``more_refs`` field is set and rules 1, 2, 3 and 15 pass, checks the
table searches like the descriptor's own, and plans the passes by first fit over the
index groups. In each pass the searches on one reference share a window and its
centre, bi-prediction pairs the two lists of each reference index, and the sums of
the table searches are written back into the table. Each job result carries its pass
plan (index groups, windows with the searches that share them, and the reference and
current bytes of each pass) and the sum writes it expects (address, data and
strobes), ready for the scoreboard and the traffic tests. A job whose ``more_refs``
fields are all zero keeps the release 1.2 rules. It also creates exactly as many
objects in the model as before, because every new object draws on the calling
thread's random numbers, so the stimulus of the existing tests does not move.

The top-level tests of further references are listed in Four references per list
below. They fail on the RTL of this release, which does not implement them.

The chroma term (Chroma term in the cost in the interface specification) is modelled
in the same search code. A job with a chroma weight reads the Cb and Cr planes of each
picture after its luma planes, the chroma LSB plane included at 10 bits. Each block's
current chroma is replicated at the chroma picture's edges, and every reference chroma
sample is clamped into the block's chroma window area before the picture's edge
replication. The four-tap filter of each eighth-pel phase is applied horizontally and
then vertically with exact sums, one rounding and one clip. The integer best, the half
and quarter candidates and the bi-prediction average all take the weighted chroma SAD,
and the chroma tiles of the windows and current blocks are counted in the reference and
current bytes. The chroma filter sits in the model beside the luma filter, with the
bilinear filter as its reset value. A job with weight zero runs the release 1.3 code
and creates no further object, so the stimulus of the existing tests stays as it was.

The Python script ``crosscheck.py`` next to the model is a second, independent
implementation. It computes small jobs straight from the specification and writes
its results to ``crosscheck_expected.txt``, which the self-test compares field by
field. Eight of its jobs have further references: a P picture with four, a B picture
with two per list, the one-pass example of Traffic with passes, the first-fit
example of Passes, a B picture with more references on list 1 than on list 0, a pair
in which three searches share one window, the one-pass example again with
``aggregate`` (two passes), and a merged pair with pairing clear (three passes). For
these the self-test also compares the pass plan and windows, the centre of every
stripe, the bytes of every pass, the completion sums, the sum writes and the table
words around them.

Eight further jobs of the cross-check have the chroma term, each with its own chroma
filter, in a ring of their own in the self-test. They cover weights 16 and 63 at both
depths, the bilinear filter and two programmed four-tap filters that reach both clip
limits (one whose phase 0 is not the identity), odd width and height, integer bests on
the edge of the window area where the clamped chroma samples differ from the picture's
edge, Ry 23 searched over the whole range (windows that start on odd luma rows), a
merged window at Rx 56, bi-prediction at 8 and 10 bits of two lists with windows of
their own (each chroma prediction clamped to its own window area), and flat pictures
with lambda zero on which every candidate of the range costs the same. A ninth chroma
job is a pair with pairing and a further reference, whose two shared windows have
centres that neither of their searches has alone. The script asserts that its jobs
reach the clips, the clamped samples and the shared centres. The self-test writes
their chroma planes with its own address rule, fills the tile bytes past the chroma
picture's edges with a value no search may use, and compares every record, the
completion sums, the table sums, the centres and the reference and current bytes with
their chroma parts.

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
LSB plane example                   the byte and bits of sample (21, 37) of the
                                    specification's example
Pictures apart in low bits only     SAD 512 per block at 10 bits and 0 at 8 bits from
                                    the same memory; 9,728 reference and 5,120 current
                                    bytes
10-bit filter example               Hraw 1,039,368, H 1015, diagonal 1007, both clip
                                    limits, the largest diagonal sum giving 1023
10-bit bi-prediction                (400 + 403 + 1) >> 1 = 402 against 404
Area costs 4,320,736 and 2,225,632  cost bits 22 and 21 of the area record
Further references, early rules     reasons 15, 3 and 2 without a table read; reason 4
                                    after reading three entries in two bursts
Merged pair with further            reason 6 for an index group on three pictures;
references                          both lists of A and list 0 of B on one picture and
                                    list 1 of B on another need three windows by the
                                    release 1.2 rule (reason 6) and two once a further
                                    reference makes the job share by reference
Rules on a table search             reasons 10, 11 and 12 from a table search alone
Shared centre                       (0, 0) and (-16, 4) for the examples with three and
                                    four searches; sums -32 over 48 and -16 over 64
                                    give -16, where truncation would give 0
Examples of Traffic with passes     the pass plans and windows of the specification's
                                    tables, 7 window reads for the pair with pairing
                                    and 8 without, each current block read twice or once
Bilinear chroma sample at phase     the specification's 86 reached by q = (-13, 21), and
(3, 5)                              91 and 102; shift 0 sums without rounding; one clip
                                    after the vertical sum; the 10-bit Craw of
                                    -523,776 and both clips; the reset register images
Chroma term of one job              chroma SAD 37 gives 37 at weight 16, 146 at 63 and
                                    12 at 5 on the partitions that hold the sample,
                                    bit 490 set, 6 reference and 6 current tiles
Largest chroma costs                908,008 for a 16x16, 324,898 for an 8x8 and
                                    1,038,536 for the bi-prediction at 10 bits and
                                    weight 63, the bounds of the specification
Reason 16                           weight without fractional search; rule 14 first;
                                    the table read before rule 16 fails
Chroma addresses                    the specification's example, Cb and Cr of chroma
                                    sample (5, 9) with their low bits, and Cr of pair
                                    (13, 21) in the next tile column; 96 and 120 units
Chroma window reads                 the specification's stripe at y0 = 32 (chroma tile
                                    rows 2 to 10, chroma LSB rows 0 to 2) and the two
                                    stripes around it, eight bursts per current block
Weight zero                         records, sums and bytes of the job without chroma,
                                    whatever the chroma planes hold
==================================  ====================================================

Testbench
---------

The testbench (``tb_wme_top``) is built from plain classes:

==================  ===============================================================
Component           Role
==================  ===============================================================
AXI slave memory    Sparse bytes; read latency 300 cycles plus a random spread by
                    default; random return order across IDs with beats interleaved,
                    or whole bursts oldest first on request;
                    random AWREADY, WREADY and B delays; SLVERR or DECERR on chosen
                    address ranges for reads and writes; stalls W on request; on
                    request a log of every read and write burst with its cycles
Lite driver         One read and one write at a time, both may start together
Picture writers     Tile layout, smooth scenes with grain, flat pictures, clips
Ring builders       Descriptors packed from the model's descriptor class
Scoreboard          Completions in ring order, every record of a completed job, the
                    record responses ahead of the completion address; a completion
                    burst with no strobe, left by an abort, is checked for its shape
                    and is not an entry; search tables (see Four references per
                    list)
Environment         Reset, register setup, submission, waits, counter checks; a
                    write of CTRL.INIT also clears the model's job history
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

Each cover point is counted by the testbench (see Coverage). The tests named are the
ones expected to hit the row's points; other tests may hit them as well.

.. list-table::
   :header-rows: 1
   :widths: 38 32 30

   * - Feature
     - Cover points
     - Tests
   * - Register reset values, masks, strobes, read-only and W1C bits, unmapped space,
       read in the cycle of a write
     - ``reg_partial_strobe``, ``reg_unmapped``, ``reg_same_cycle_read_write``
     - reg_access
   * - P job, one reference, temporal only
     - ``job_p``, ``pred_temporal``, ``status_valid``
     - p_single
   * - Fractional search on and off
     - ``frac_on``, ``frac_off``
     - p_single, one_block, random
   * - B job with two references, bi cost
     - ``job_b``
     - b_two_refs, random
   * - Sizes not a multiple of 16 or 4
     - ``size_width_not_16``, ``size_height_not_16``, ``size_width_not_4``,
       ``size_height_not_4``
     - odd_sizes, random, ladder (43x24)
   * - One-block picture
     - ``size_one_block``
     - one_block
   * - Tile-row stride wider than the picture, with the pad tiles and the tile pixels
       past the right and bottom edge filled with alternating 0x00 and 0xFF
     - ``stride_padded``
     - cover_stride
   * - H.264, HEVC and bilinear filters
     - ``filter_h264``, ``filter_hevc``, ``filter_bilinear``
     - one_block, random
   * - Lambda and cost table
     - ``lambda_large``, ``cost_table_zero``
     - random, flat_costs
   * - Identical costs, tie-break by magnitude, then y, then x, in the integer and
       fractional search
     - ``tie_magnitude``, ``tie_vertical``, ``tie_horizontal``, ``tie_fractional``
     - flat_costs, random
   * - Predictors far outside the window, centre clamps at all four edges, GOP-16
       distances, saturation
     - ``pred_clamp_left``, ``pred_clamp_right``, ``pred_clamp_top``,
       ``pred_clamp_bottom``, ``centre_clamp_left``, ``centre_clamp_right``,
       ``centre_clamp_top``, ``centre_clamp_bottom``, ``temporal_distance_16``,
       ``temporal_negative``, ``pred_saturated``
     - far_predictors, random, cover_pred_sat
   * - GOP size and level, GOP-8 at levels 1 and 2 and GOP-16 at levels 1 to 3
     - ``gop_flat``, ``gop_16``, ``gop_level_top``, ``gop_level_mid``
     - far_predictors, cover_gop_mid
   * - Predictor enables, spatial neighbours at the edge of the source field
     - ``pred_none``, ``pred_zero``, ``pred_centre``, ``pred_spatial_colocated``,
       ``pred_spatial_left``, ``pred_spatial_right``, ``pred_spatial_up``,
       ``pred_spatial_down``, ``pred_spatial_edge``
     - random, ladder
   * - Ranges at their limits, refinement of the whole range and of one point
     - ``range_x_limit``, ``range_x_merged_limit``, ``range_y_limit``,
       ``range_x_zero``, ``range_y_zero``, ``refine_whole``, ``refine_zero``
     - flat_costs, far_predictors, cplus_pairing, random
   * - Validation reasons 1 to 12, merged pairs counted by windows
     - ``reason_size``, ``reason_stride``, ``reason_references``, ``reason_range``,
       ``reason_refinement``, ``reason_merged``, ``reason_gop``, ``reason_layer``,
       ``reason_scale``, ``reason_own_field``, ``reason_distance``,
       ``reason_producer``, ``status_invalid``
     - validation
   * - Source is the job's own field
     - ``reason_own_field``
     - own_field
   * - Descriptors naming each other
     - ``producer_mutual``, ``status_source_failed``
     - mutual_producers
   * - Producer later in the ring
     - ``producer_later``
     - producer_later
   * - Producer still writing (row waits)
     - ``producer_inflight``
     - producer_inflight
   * - Groups as unbroken runs of entries, offsets to entries not fetched since reset or
       INIT
     - ``reason_producer``, ``ctrl_init``
     - order_groups, order_history
   * - Four-job table full of waiting jobs, so the oldest fails with reason 12
     - ``reason_producer``, ``status_source_failed``
     - order_full_table
   * - Producer not yet submitted, producer failing on its last read or write, producer
       and consumer writing the same field
     - ``producer_later``, ``producer_inflight``, ``status_source_failed``
     - order_wait, order_late_error, order_same_field
   * - Filter lengths 0 and 1, which use no taps
     - none
     - order_short_filter
   * - Filter corners: taps of 127 and -128 on every position and alternating, shifts 0
       to 15, every length from 0 to 15, usual filters at shifts 0 and 15, on pictures of
       all 255, all 0, 0/255 checkerboards and stripes and random, with the current
       picture taken from the reference at a quarter-pel vector so that filtered samples
       decide the reported costs
     - none
     - filter_extreme
   * - Source failed taken from an invalid producer but not passed on through a
       producer that only has source failed
     - ``status_source_failed``, ``producer_later``
     - order_chain_failed
   * - Spatial chain across rungs
     - ``layer_0``, ``layer_1``, ``layer_2``, ``layer_3``, ``producer_earlier``
     - ladder, producer_later, producer_inflight
   * - Read error, source read error, current-picture read error
     - ``read_error_reference``, ``read_error_current``, ``read_error_source``,
       ``status_read_error``, ``resp_slverr``, ``resp_decerr``
     - read_error, stage_rderr_ref, stage_rderr_cur, stage_rderr_pred
   * - Write error
     - ``write_error_record``, ``status_write_error``
     - write_error
   * - Descriptor read fault, INIT
     - ``read_error_descriptor``, ``fault_descriptor_read``, ``status_halted``,
       ``irq_fault``, ``ctrl_init``
     - desc_read_error, stage_rderr_desc
   * - Search table read fault with descriptors and tables of later jobs in flight,
       the error answered 0 to 47 cycles late: no read presented beyond those that
       the specification still allows, fault registers and interrupt
     - ``fault_descriptor_read``
     - table_fault_sweep
   * - Completion write fault, abort and INIT
     - ``write_error_completion``, ``fault_completion_write``
     - cmpl_write_error
   * - Full descriptor ring, wrap
     - ``desc_ring_full``, ``desc_ring_wrap``
     - desc_ring_full
   * - Full completion ring, COMPLETION_FULL
     - ``cmpl_ring_full``, ``cmpl_ring_wrap``, ``status_cmpl_full``
     - cmpl_ring_full
   * - Interrupt enables and clearing
     - ``irq_raised``, ``irq_cleared``, ``irq_completion``, ``irq_job_error``,
       ``irq_w1c``
     - irq
   * - Abort with reads in flight
     - ``abort_reads_inflight``, ``status_aborting``, ``irq_abort_done``
     - abort_inflight
   * - Abort with write data stalled
     - ``abort_writes_stalled``, ``abort_zero_strobe``
     - abort_wstall
   * - Abort with write responses outstanding, during a completion write, and with no
       burst outstanding
     - ``abort_responses_pending``, ``abort_completion_inflight``,
       ``abort_no_traffic``
     - stage_abort_bhold, stage_abort_cmpl_w, stage_abort_cmpl_b, stage_abort_idle,
       stage_abort_nojob
   * - Abort at each stage of a job: descriptor fetch, predictor reads, window fill,
       window slot reuse, bi-prediction, record data stalled, completion address held
       by the interconnect, records queued for writing
     - ``abort_reads_inflight``, ``abort_writes_stalled``, ``abort_zero_strobe``
     - stage_abort_desc, stage_abort_pred, stage_abort_fill, stage_abort_slots,
       stage_abort_bipred, stage_abort_wstall, stage_abort_cmpl_aw, stage_abort_queued
   * - Doorbell and ENABLE in the first cycles after ABORT_DONE, two aborts back to back
     - ``abort_reads_inflight``, ``abort_no_traffic``
     - stage_abort_doorbell, stage_abort_twice
   * - Reset in traffic, first-cycle access
     - ``reset_in_traffic``, ``reset_first_cycle_access``
     - reset_midtraffic
   * - Level C+, pairing, merged windows, merged P job followed by a paired B job
     - ``level_c``, ``level_cplus``, ``level_cplus_short_stripe``, ``job_pair``,
       ``job_pair_two_refs``, ``pairing_shared``, ``pairing_two_shared``,
       ``pairing_crossed``, ``pairing_unshared``, ``pair_independent``, ``merged_p``,
       ``merged_pair``, ``merged_range_wide``, ``two_lists_same_reference``
     - cplus_pairing, layout_change, random, validation, flat_costs
   * - Window layouts changing between back-to-back jobs
     - ``window_layout_change``
     - layout_change
   * - Single-window P jobs at ±24 by ±12 across stripe boundaries
     - none
     - stripe_boundary
   * - Byte counters, CLEAR_COUNTERS
     - ``counters_read``, ``counters_cleared``
     - traffic, p_single, cplus_pairing, ladder
   * - CLEAR_COUNTERS taken with W and R beats in the cycles around it, each counter
       against the handshakes after the clear's cycle
     - ``counters_cleared``
     - counter_clear
   * - Aggregating Level C+ jobs on pictures of fewer than four block columns or one
       block row (32x32, 48x48, 80x16), from a random state of wme_agg
     - none
     - agg_small_pictures
   * - Read data out of order and interleaved, 32 and 64 reads outstanding,
       backpressure on AR, AW and W, write responses delayed
     - ``read_out_of_order``, ``read_interleaved``, ``read_outstanding_32``,
       ``read_outstanding_64``, ``read_ar_backpressure``, ``write_aw_backpressure``,
       ``write_w_backpressure``, ``write_b_delay``
     - random, perf_occupancy
   * - Throughput projected to the ladder, cycles per search, stripe and job overhead
     - none
     - perf_top, perf_small, throughput
   * - Job boundary between jobs of different lambda: the next job's first search
       issued right behind the previous job in ime, and accepted without a stall in bip
     - none
     - unit_ime (back-to-back jobs, short jobs), unit_bip (back-to-back jobs), perf_top
   * - Fractional search back to back, results 64 cycles apart within a job and across
       job changes of different lambda; lanes read only plane copies their own search
       has filled (assertion in ``wme_fme_sad``)
     - none
     - unit_fme (rate, rate across jobs)
   * - Occupancy with write backpressure
     - none
     - perf_occupancy
   * - Array occupancy on wide single-window, two-reference and merged ranges, random
       jobs with range x above 32 in every mode
     - none
     - range_p48, range_p40, range_p33, range_b48, range_merged96, range_random
   * - Reference bytes of Level C+ against C, pairing against independent
     - none
     - perf_top, perf_top_c, perf_top_nopair
   * - Figures at 32 read bursts
     - none
     - perf_top_32 (perf_top at ``-GReadBursts=32``)
   * - Jobs queued back to back while the next stripe fills: merged P jobs and paired B
       jobs on four windows in turn, two-window jobs on alternating window sets, pairs
       on three windows, jobs of one stripe, pictures one block wide or high (13-pixel
       sizes run as invalid jobs between them), one-block-wide jobs of more than 128
       stripes, one-block-high jobs reading the field of the job before them, the last
       job in the ring, a doorbell during the last stripe and a ring that wraps, all at
       300-cycle reads with write backpressure, and batches of random jobs of any
       window layout, every other batch on random memory timing. The port's read bytes
       must equal the read counters.
     - none
     - fill_layouts, fill_one_stripe, fill_thin, fill_ring_end, fill_random,
       fill_layouts_32 (at ``-GReadBursts=32``)
   * - Abort and SLVERR or DECERR on a reference read of the next stripe's fill, or of
       the next job's first stripe while the previous job's last stripe runs, at 64 and
       32 read bursts
     - none
     - fill_abort, fill_rderr, fill_abort_32, fill_rderr_32
   * - Write data or write responses held for thousands of cycles from the last columns
       of a stripe or from the next job's first reference read, and a read address
       channel that takes one address in six, at 64 and 32 read bursts
     - none
     - fill_stall, fill_stall_32 (at ``-GReadBursts=32``)
   * - ENABLE cleared at the next job's first fill, and a completion ring of two
       entries drained slowly while the jobs behind the waiting entry fill and run
     - none
     - fill_control
   * - Array occupancy of two references at ±40 and ±33 by ±24; every occupancy and
       throughput test also prints the read port's bound (read bytes per search at the
       port over the 13.1 bytes per cycle of ``unit_rdma_s1``, against the array's
       busy cycles per search)
     - none
     - fill_b40, fill_b33
   * - Window layout changes between jobs of one stripe, all queued before one
       doorbell: three windows, one chained window and three windows again after a
       one-window job, and one chained window, four windows and two references at ±48
       by ±24. Both orders
       also run behind zero to three one-window jobs, so the window pointer takes each
       of its four values at the change. Each order runs at three read timings, with
       the chained window merged at ±64 and unmerged at ±48. Random runs of 20 to 40
       jobs of one or two stripes mix one to four unchained windows with one or two
       chained windows, and one batch of 218 one-stripe jobs walks every order of
       three of the six layouts. A hang fails at the watchdog.
     - none
     - hang_u1u3c1u3, hang_c1u4c2, hang_lead0_u3c1u3, hang_lead1_u3c1u3,
       hang_lead2_u3c1u3, hang_lead3_u3c1u3, hang_lead0_c1u4c2, hang_lead1_c1u4c2,
       hang_lead2_c1u4c2, hang_lead3_c1u4c2 (``+test=hang_lead_...`` with ``+lead=0``
       to ``3``), hang_random, hang_triples
   * - Partition aggregation on the GOP-8 ladder and on the clip ladder, every area
       record of every search scored against the model
     - ``aggregate_four_searches``
     - agg_ladder, agg_gop, agg_pair, agg_random
   * - One whole area of one search, also run on the synthesized netlist
     - none
     - agg_one_area
   * - Aggregation in a merged ±96 P job, and full search at ±24 by ±12 and ±12 by ±24
       (1,225 candidates)
     - none
     - agg_merged, agg_full
   * - Refinement regions of consecutive blocks offset by 2rx and 2ry, so an area
       partition has one candidate or none; the test predicts the valid bits itself
     - ``area_empty_candidates``, ``area_short_list``
     - agg_regions, agg_random
   * - Area records at the right and bottom edge: 1080, 540 and 2160 rows, bh mod 4 of
       1, 2 and 3, bw mod 4 of 1, 2 and 3, 992 columns
     - ``area_right_edge``, ``area_bottom_edge``
     - agg_heights, agg_tall, agg_widths
   * - Producer and consumer with aggregation, the consumer overlapping the producer's
       last columns
     - none
     - agg_chain
   * - Abort after 6, 20 and 40 records and a read error in mid-stripe with
       aggregation, each followed by a clean aggregating job
     - none
     - agg_abort_top, agg_abort_bottom, agg_abort_last, agg_read_error
   * - Jobs back to back that switch aggregation on and off
     - ``aggregate_then_plain``, ``plain_then_aggregate``
     - agg_toggle
   * - Validation reasons 13 and 14, their order against the earlier rules, exactly
       1,225 candidates accepted
     - ``reason_aggregate_level``, ``reason_aggregate_region``
     - agg_validation
   * - Throughput, occupancy and traffic with aggregation on every job, beside the same
       figures with it off
     - none
     - perf_agg_top, perf_agg_small, perf_agg_occupancy, perf_agg_top_nopair
   * - 10-bit ladder from 10-bit clips at Level C and Level C+, pair jobs with and
       without shared windows, merged ±96 windows, fractional search on
     - ``depth_8``, ``depth_10``, ``depth10_pair``, ``depth10_pairing_shared``,
       ``depth10_merged``, ``depth10_level_cplus``, ``depth10_frac``
     - depth_ladder, depth_pair, depth_merged, depth_one_block
   * - 8-tap filters driven to both clip limits at 10 bits: taps of 127 on samples of
       1023, negative and sharpening taps at black and white edges; the test counts
       the clipped samples from its own filter sums
     - ``clip_low_10``, ``clip_high_10``
     - depth_filter_clip, depth_mixed
   * - 10-bit bi-prediction with odd sums, and flat 10-bit pictures with non-zero low
       bits, where every candidate ties
     - none
     - depth_bipred, depth_flat
   * - 10-bit widths and heights not a multiple of 16, windows that start inside an LSB
       tile row and partial LSB tiles at the right and bottom
     - none
     - depth_sizes
   * - Reads per MSB and per LSB tile at the AXI port against the traffic rules, for
       Level C+ and for pairing, computed by the test; an 8-bit job on 10-bit pictures
       reads no LSB tile
     - none
     - depth_tile_reads, depth_sizes
   * - 10-bit aggregation with 64x64 costs above 2^21, area cost bits 22:21 checked
       against the test's own sums
     - ``depth10_aggregate``
     - depth_agg_area
   * - 8-bit and 10-bit jobs back to back in both orders behind one doorbell, with
       fractional search on and the next job's fills overlapping the previous job's last
       records
     - ``depth_8_then_10``, ``depth_10_then_8``
     - depth_mixed
   * - Abort with LSB bursts in flight, and SLVERR or DECERR on LSB bursts of references
       and current pictures only, each followed by a clean 10-bit job
     - ``read_error_lsb``
     - depth_abort, depth_lsb_error
   * - Throughput, occupancy and traffic of the 10-bit ladder, beside the 8-bit figures
     - none
     - perf_top10, perf_top_c10, perf_top_nopair10, perf_small10, perf_occupancy10
   * - Tie-breaks decided by y before x: an inverted checkerboard, where (0, -1) and
       (-1, 0) tie on cost and magnitude, for block and area records at 8 and 10 bits;
       the test computes the winning vector itself and checks both the block and the
       model
     - none
     - review_tiebreak, review_tiebreak10
   * - Cycles per search of a four-search job at the smallest regions with aggregation
       off, on and off again, at a bound of 1% with the repeat noise below 0.5%
     - none
     - review_agg_rate
   * - Abort after an area row's top stripe is written and before its bottom stripe
       closes, then a new aggregating job on the same fields, every area record
       checked
     - none
     - review_agg_abort
   * - Cycles per search of a four-search pair job at one-vector regions, 5 and 9 blocks
       wide and five block rows, with aggregation off and on. The last area of each row
       is one block column, so eight records close within twelve passes in the bottom
       stripe and within eight in the one-row last stripe. Every run starts from reset
       with fixed memory timing and repeats to the cycle, so the cycles per search and
       the stripe cycles per search must be equal with aggregation off and on. A third
       run at 5 blocks with aggregation off must match the first to the cycle, which
       checks that premise.
     - ``aggregate_four_searches``, ``area_right_edge``, ``area_bottom_edge``,
       ``level_cplus_short_stripe``, ``refine_zero``
     - signoff_agg_rate
   * - Further references per list: a P picture with four, B pictures with two and
       four per list over four and eight pictures, lists naming one picture twice,
       list 1 longer than list 0, 10-bit pictures, fractional search off and on, and
       random jobs; every record of every index, the table sums and the table reads
     - ``passes_1``, ``passes_2``, ``window_shared_in_picture``, ``sum_write``,
       ``bipred_index_1``, ``bipred_index_2``, ``bipred_index_3``
     - refs_p_four, refs_b_two, refs_b_four, refs_b_eight, refs_same_picture,
       refs_list1_longer, refs_depth10, refs_frac, refs_random
   * - Pass plans of three to eight passes: merged pairs with pairing clear, and the
       eight-pass pair with a consumer of its first field
     - ``passes_3``, ``passes_4``, ``passes_5``, ``passes_6``, ``passes_7``,
       ``passes_8``
     - refs_pass_counts, refs_merged_pair_eight
   * - Tile reads of each reference and current picture per stripe and pass, against
       the worked examples of the specification, and merged B pictures in one and in
       two passes
     - none
     - refs_pair_five, refs_pair_five_unpaired, refs_merged_b, refs_agg_passes
   * - Validation of further references: reason 15 in its three forms without a table
       read, reason 6 for a merged index group on three pictures, and reasons 10, 11
       and 12 from a table search, each followed by a valid job
     - ``reason_further_references``
     - refs_validation
   * - Cycles per search, busy share and bytes of further references, each beside the
       same searches in jobs without them
     - none
     - perf_refs_p, perf_refs_b, perf_refs_pair
   * - Abort in a later pass and during the sum writes, a read error in a later pass,
       SLVERR on a sum write, a table read error, and jobs with and without further
       references behind one doorbell
     - none
     - refs_abort_pass, refs_abort_sums, refs_read_error, refs_sum_write_error,
       refs_table_error, refs_mixed
   * - One window shared by three, five, six, seven and eight searches in single
       pictures, pairs and merged jobs, with sums of the searches' centres that are
       negative and off a multiple of n, positive, and exact multiples, and centres
       clamped before they are summed
     - ``window_shared_in_picture``
     - refs_share3, refs_share5, refs_share6, refs_share7, refs_share8

The measurement tests check their records against the model like every other test
and print their figures; ``dv/perf/project.py`` projects them to the full ladder and
fails when a target is missed (85% of 480 MHz, 90% occupancy, 30% fewer reference
bytes for Level C+ than Level C and 20% fewer for pairing). The throughput,
occupancy and ladder tests on the small clips print figures only.

The layout constraints now time ime's window read request as a register output
(``syn/layout``), and ime gained assertions on that register but no change of logic.
The request at swm's port is therefore the same cycle for cycle, which the runs below
confirm. The test runner of ``make test`` ran them on the commit before the change
(d43844a) and on the commit with the assertions (86459fc), with the simulator on one
thread, and each test's log is the same byte for byte in both runs.

=========================  ============================================  ==========  ==========
Test                       Figure                                        d43844a     86459fc
=========================  ============================================  ==========  ==========
top_perf_top_41            cycles per search                             64.00       64.00
top_perf_top10_313         cycles per search                             64.31       64.31
top_perf_agg_top_47        cycles per search                             64.00       64.00
top_review_agg_rate_253    cycles per search, aggregation off and on,    64.0, 64.0  64.0, 64.0
                           at 1x1 regions (shared windows)
top_review_agg_rate_253    the same at 17x17 regions                     86.0, 86.0  86.0, 86.0
=========================  ============================================  ==========  ==========

The ladder measurements were run again by the test runner of ``make test`` on the
integrated RTL of release 1.3 (3562e2c) and, for two of them, on the last commit of
release 1.2 (87c0085). The figures that the targets use are unchanged: 64.00 cycles
per search, 93.6% busy and 5,103,360 reference bytes. At 10 bits the cycles per search
fell from 64.31 to 64.27, and the job and stripe overheads of both depths fell
(``dv/perf/project.py`` scales them to the ladder). The occupancy and aggregation runs
were not run on 87c0085, so their column gives the figures of the README of release
1.2, which also states that every figure with aggregation equals the figure without
it. On 3562e2c ``top_perf_agg_top_47`` gives the busy share and reference bytes of
``top_perf_top_41``.

=========================  ===================================  ==========  ==========
Test                       Figure                               1.2         1.3
=========================  ===================================  ==========  ==========
top_perf_top_41            cycles per search                    64.00       64.00
top_perf_top_41            busy share, reference bytes          0.935,      0.936,
                                                                5,103,360   5,103,360
top_perf_top_41            stripe and job overhead, cycles      11.5, 2.0   11.9, -11.1
top_perf_occupancy_45      busy share                           93.6%       0.936
top_perf_agg_top_47        cycles per search                    64.0        64.00
top_perf_top10_313         cycles per search                    64.31       64.27
top_perf_top10_313         busy share, reference bytes          0.923,      0.924,
                                                                6,434,560   6,434,560
top_perf_top10_313         stripe and job overhead, cycles      53.9, 68.5  44.0, 19.0
=========================  ===================================  ==========  ==========

Chroma term
~~~~~~~~~~~

A picture can carry the chroma planes of Chroma planes in the interface
specification. The picture writer works out their addresses itself rather than taking
them from the model. It first fills every byte of the chroma planes with 0x00 and 0xFF
by turns and then writes the samples, so tile bytes and low bits past the chroma edges
keep values that must never be used. The chroma scene is the luma scene far from the
luma part, sampled at even luma positions and moved by the picture's own pan, so a
current block's chroma matches its reference at the same vector as its luma. The
environment writes ``CHROMA_TAPS`` and ``CHROMA_CTRL`` through the Lite driver with
the model's image and resets that image with the block. The scoreboard reports a
wrong bit 490 as the chroma field. None of this runs on the paths of the older tests,
so their stimulus and logs are unchanged.

Every chroma test checks the packed word 30 against the descriptor table, that the
model reads chroma for each valid job with a weight and none without, and uses a
cycle limit per batch besides the watchdog. The RTL of this release does not
implement the term, so every test but chroma_zero fails on it and is listed among the
failing tests of the known issues.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - chroma_zero
     - P and B jobs (two references and a picture B) at 8 and 10 bits with fractional
       search and weight zero on pictures whose chroma planes hold only poison. Each
       runs beside the same job on pictures without chroma planes. Records in memory
       and in the model, completion words, RD_REF and RD_CUR and the offsets of every
       luma read must agree, and no chroma byte may be read.
   * - chroma_weights
     - Weights 16 and 63 at 8 and 10 bits on smooth chroma, and on white current
       chroma against black references beside a twin of weight zero. There the
       model's records must equal the twin's with ``(wc * 2 n * white + 8) >> 4``
       added to the cost of each partition of n chroma samples per component. A
       10-bit job with white against black in luma and chroma, lambda 4095 and a
       cost table of 255 gives the largest costs.
   * - chroma_filter
     - The reset filter, then programmed four-tap filters with shift 3, shift 0 and
       shift 7 with taps of -64 and 127, on black and white chroma bars. An
       independent filter over the reference shows that each programmed filter
       leaves the sample range on both sides. The registers are read back after the
       jobs and again after a reset.
   * - chroma_edges
     - 37x23, 45x45, 17x31 and 63x21 pictures, so the chroma edge falls at
       ``ceil(W/2)`` and ``ceil(H/2)``, with pans equal to the range so that integer
       bests lie on the edge of the window area and the filter needs clamped samples.
   * - chroma_odd_ry
     - Ry of 23 at Level C and C+, and at 10 bits, with the byte counters.
   * - chroma_modes
     - Level C and C+, pairs with pairing on and off on a shared reference, and a
       merged job of range 96, behind one doorbell, with the byte counters.
   * - chroma_bi
     - Bi-prediction on two references, a pair with two each, further references per
       list, and a job of four references per list that the model plans in two passes.
   * - chroma_agg
     - Aggregation at 8 and 10 bits beside a twin of weight zero. The model's area
       records of both must be equal, and the scoreboard compares the block's with them.
   * - chroma_mixed
     - Six jobs behind one doorbell that change between weights 20, 0, 45 and 63 and
       between 8 and 10 bits in both orders.
   * - chroma_flat
     - Flat luma over the whole range at 8 and 10 bits and two cost tables, with flat
       chroma that differs by 40 in Cb and 60 in Cr between the current picture and
       the picture both references name. Every candidate ties, and the model's records
       must equal those of a twin of weight zero with the constant term added to every
       cost and bi cost.
   * - chroma_errors
     - SLVERR on the first chroma burst of a reference at 8 bits and DECERR on a
       chroma burst of a current block at 10 bits, each followed by a good job. Then
       four chroma jobs are aborted at their first chroma read and run again. A block
       that reads no chroma within 20,000 cycles fails a check and is aborted then.
   * - chroma_validation
     - Reason 16 for a weight with fractional search off, reason 13 ahead of it, a
       valid job of weight 1, and reason 16 in a job with further references, which
       still reads its table.
   * - chroma_traffic
     - The read count of every chroma tile of references and current pictures, from
       the traffic rules with the window centred at (0, 0): Level C+ at 8 and 10 bits
       (chroma LSB tiles included), a Level C+ pair with pairing on one shared
       reference (one window a stripe) and a Level C pair with pairing off (two). The
       model's chroma bytes must equal the same count.

Four references per list
------------------------

A job with further references is built from pictures of a small GOP, each the scene
moved by half its time in x and a quarter in y. The test gives the lists of each
search as GOP times, index 0 first. The builder writes the search table in the order
of the specification (index, then list), gives every table search its own record
field and, with predictor 7, its own temporal field, and fills words 5 and 6 of every
entry with 0xA5A5A5A5 and 0x5A5A5A5A and word 7 with 0xC3C30000 plus the entry
number. The sums of these pictures stay far below the patterns, and the test checks
that no expected sum equals its pattern.

The scoreboard extends its checks to every search of every index:

* Block records and area records of every table search are compared with the model
  like those of index 0.
* A search table becomes guarded when its job is handed to the scoreboard. Every
  write into it must be one beat of 16 bytes at ``64 * table + 32 e + 16`` for an
  entry e below E, with WSTRB ``0x0FF0`` (or zero after an abort). A single-beat
  write outside every table fails.
* At the completion of a valid job each table search has exactly one sum write. Its
  data and words 5 and 6 in memory hold the model's sums (when the job has no read or
  write error), words 0 to 4 and 7 are as software wrote them, its response came
  before the completion address, its address came after the last block record of
  its pass and of every earlier pass, and after every sum write of an earlier pass.
* With the read log on, a job reads its table as ``ceil(E / 2)`` bursts, each once,
  after both descriptor bursts returned and before the next descriptor's first burst,
  and reads nothing at the table address when word 30 is zero or rules 1, 2, 3 or 15
  fail.
* The byte counters take the table bytes in RD_DESC and 16 bytes per sum write in WR.

Where a test checks the read-once rule or its departure, it counts the reads of every
tile of each picture. The jobs use predictors 0 and 1 only, so every window is centred
at (0, 0), and the test finds the stripes whose window covers each tile row from the
Traffic rules (every tile column, and the window's rows that lie in the picture). A
reference named by n windows in every stripe must then have each tile read n times for
each stripe that covers its row, so a window read in the wrong stripe shows as well
as a missing or extra one. A tile of a current picture is read once in each pass that
has a search of the picture, because the block rows of these pictures are whole tile
rows. The windows per stripe come from the specification's examples.

The shared-window tests (``+test=refs_share`` with ``+searches=3`` to ``8``) give every
search on one reference a centre of its own. Each such search has a temporal field
whose vector is the same for all blocks of a stripe and four times the wanted centre,
so its stripe average is exactly that centre before the clamp. The test works out the
clamped centres and the shared centre of each stripe from Windows of a pass with its
own arithmetic, checks that the model used them and that the model shares one window
among all n searches, and counts the reads of every tile of the shared picture
against the rows that the window of each stripe covers at these centres. The y centre therefore shows at the port. The x centre does not,
because the clamp keeps every window across all tile columns of the picture, so it is
checked through the records alone. With ranges of ±24 or ±40 by ±8, refinement of ±2
and only the centre and temporal predictors, the records depend on it. Run by hand
against the RTL, copies of the model that divided the x sum, or the y sum, toward zero gave record and sum
mismatches in all five tests. A copy that divided both through ``floor(2^24 / n)``,
as the stripe average does, gave them in the tests of three to seven searches. With
eight that reciprocal is exact and changes no centre.

Each test runs two jobs on 64 by 64 pictures, the second with every centre negated.
Every job has a stripe whose x sum and a stripe whose y sum are negative and not a
multiple of 16 n and 4 n, and a stripe with a positive sum off a multiple. The Level C
job of each test has four stripes, and its last two have sums that are exact
multiples. For example, the three searches of the first stripe of the P picture have
the centres (-32, -8), (0, 4) and (16, 0), so the sums -16 and -4 give the centre
(-16, -4), where division toward zero would give (0, 0).

=========================  ===========================================================
Test                       Jobs and what it checks
=========================  ===========================================================
refs_p_four                P picture with four references, fractional search and
                           temporal predictors; ID reads 0x574D0103
refs_b_two                 B picture with two per list over four pictures, one pass
refs_b_four                four per list over four pictures (first example of Traffic
                           with passes): one pass, each reference read once per
                           stripe and each current block once
refs_b_eight               four per list over eight pictures: two passes, each
                           reference once per stripe, current blocks twice
refs_same_picture          one picture in both lists and twice in one list, sharing
                           one window; eight searches on two pictures, whose temporal
                           vectors give each search of a window a centre of its own
refs_list1_longer          ``more_refs`` 0 and 2: bi costs at index 0 only, alone and
                           on picture B of a pair
refs_pair_five             the pair (B1, B3) on five references with pairing: P0 and B4
                           read twice per stripe, B2, P-8 and P8 once, every current
                           block twice
refs_pair_five_unpaired    the same with pairing clear: eight window reads per stripe,
                           current blocks once
refs_merged_b              merged B pictures packing into one pass and into two
refs_merged_pair_eight     merged pair with pairing clear on eight pictures each
                           (eight passes), then a job whose temporal source is the
                           field of search (0, 0); its first read of that field must
                           follow the responses of the top two rows of pass 7. The
                           planner's assertion ``pass_opened_unused`` fails a pass
                           opened on a pass index already planned; on a copy of the
                           RTL whose planner steps the pass index by two, this test
                           fails that assertion at its fifth pass
refs_pass_counts           merged pairs with pairing clear in three to seven passes
refs_agg_passes            the first example with aggregation: two passes on the same
                           four references, every reference twice per stripe, area
                           records of every search
refs_depth10               10-bit B picture and pair with further references
refs_frac                  the same lists with fractional search off and on
refs_abort_pass            abort at the first record write of pass 1; every entry
                           holds its pattern or its sums, in pass order, words 0 to 4
                           and 7 unchanged; the job then runs again from DESC_CONS and
                           reads its table again
refs_abort_sums            the same with the abort at the first sum write of a
                           one-pass job
refs_read_error            SLVERR on a reference that only pass 1 names: read error,
                           one sum write per table search, the next job clean
refs_sum_write_error       SLVERR on one sum write: write error, the entry keeps its
                           pattern, the consumer of the job reports source failed
refs_table_error           SLVERR on the second table burst: FAULT_STATUS 0x9 and
                           FAULT_ADDR at that burst, no write by the job, which runs
                           after ABORT and INIT
refs_validation            reason 15 three ways (the first with table address 0,
                           where a read would get DECERR), reason 6, reasons 11, 12
                           and 10 from entry 1; each followed by a valid job
refs_mixed                 six jobs behind one doorbell, half without further
                           references but with a table address that must not be read
refs_random                random jobs over a GOP of eight pictures, seeds 531 and 532
refs_share3                a P picture naming one reference three times, then a pair
                           with pairing (Level C+) that names it once in picture A and
                           twice in picture B
refs_share5                a B picture (Level C+) with three and two searches on one
                           reference, one centre clamped at the top; a merged pair with
                           pairing with five searches on it beside a window of one
refs_share6                a pair with pairing and three searches per picture; a merged
                           B picture (Level C+) with three per list
refs_share7                a B picture with seven searches on one reference and one on
                           another, one centre clamped at the left; a pair with pairing
                           (Level C+) with four and three
refs_share8                a B picture (Level C+) with four per list on one reference; a
                           merged pair with pairing and two per list
=========================  ===========================================================

Three measurement tests run each configuration below twice, first as one job with
further references and then, from idle again, as the same searches in jobs without
them. Every job takes the top-rung fields of ``perf_top`` (Level C+, 8 bits, ±16 by
±16, refinement ±6, every predictor, fractional search) on pictures of 320 by 256 at
300-cycle read latency, and every record of both runs is checked against the model.
The spatial and temporal fields hold one vector each, so every search has a known
primary predictor.

A job without further references holds at most two searches of one picture, so the
P picture with four references is set beside two P jobs of two references, the
closest the descriptor allows (the same four windows, current blocks read twice
rather than four times). Each B picture is set beside one B job per reference index
with searches (0, i) and (1, i), and the pair (the example of Traffic with passes at
twice its times, so that every distance is even) beside the pair jobs of index 0 and
index 1 with the same pairing. With pairing set those two jobs have exactly the
windows of the job's two passes.

For each run the test finds the cycles per search inside each stripe of each pass
from the record writes, and reports their median as ``perf_top`` does. It also
reports the cycles per search from the first record write to the last, which
includes every stripe, pass and job boundary, the busy share of the stripe cycles,
and RD_REF and RD_CUR. It fails when:

* the passes and window reads per stripe that it plans by the specification differ
  from the specification's (and from the model's pass count)
* RD_REF differs from the tiles of every window of every pass and stripe, which the
  test computes from the window centres by the Traffic rules, or the read bursts of
  one reference picture differ from its own share
* RD_CUR differs from four bursts per block for each pass and picture
* the job with further references needs more than 1% more cycles per search inside
  a stripe than its comparison, more than 2% more with boundaries, or reads more
  reference bytes, or its array is busy for a share more than 2 points lower

Inside a stripe both runs use the same 64-cycle search, so the 1% margin only covers
a median that lands on a stripe still filling. The 2% margin with boundaries is 1,600
to 3,300 cycles at 256 rows, less than the about 5,000 cycles that a pass would lose
if it waited for the first stripe of its four windows. Before sched held the stripe
request behind a stripe on four windows (architecture, Next-stripe fills), a pass of
four searches on one picture settled only after two or three stripes (65.11, 65.28
and 65.26 cycles per search at 128, 256 and 384 rows for the P picture, and 64.45
against 65.08 at 128 and 256 rows for the B picture over eight pictures), so the tests
run 256 rows. Each test prints every stripe's rate.

Each cell gives the job with further references first and its comparison second.

.. list-table::
   :header-rows: 1
   :widths: 26 9 10 10 9 14 12 10

   * - Configuration
     - Passes, window reads
     - Cycles per search
     - With boundaries
     - Busy, %
     - Reference bytes
     - Current bytes
     - Test
   * - P picture, four references, beside two P jobs of two
     - 1, 4 / 2, 4
     - 64.00 / 64.00
     - 64.00 / 64.37
     - 91.2 / 92.6
     - 614,400 / 614,400
     - 81,920 / 163,840
     - perf_refs_p
   * - B picture, two per list, beside two B jobs
     - 1, 4 / 2, 4
     - 64.00 / 64.00
     - 64.00 / 64.33
     - 91.2 / 92.6
     - 614,400 / 614,400
     - 81,920 / 163,840
     - perf_refs_p
   * - B picture, four per list over four pictures, beside four B jobs
     - 1, 4 / 4, 8
     - 64.00 / 64.00
     - 64.00 / 64.16
     - 92.5 / 93.2
     - 614,400 / 1,228,800
     - 81,920 / 327,680
     - perf_refs_b
   * - B picture, four per list over eight pictures, beside four B jobs
     - 2, 8 / 4, 8
     - 64.00 / 64.00
     - 64.00 / 64.15
     - 92.4 / 93.2
     - 1,228,800 / 1,228,800
     - 163,840 / 327,680
     - perf_refs_b
   * - Pair, two per list, pairing set, beside two pair jobs
     - 2, 7 / 2, 7
     - 64.00 / 64.00
     - 64.55 / 64.56
     - 92.6 / 92.6
     - 1,075,200 / 1,075,200
     - 327,680 / 327,680
     - perf_refs_pair
   * - Pair, two per list, pairing clear, beside two pair jobs
     - 2, 8 / 4, 8
     - 64.00 / 64.00
     - 64.00 / 64.12
     - 92.4 / 93.2
     - 1,228,800 / 1,228,800
     - 163,840 / 327,680
     - perf_refs_pair

Every reference and current byte count matches the traffic rules and the model, so
the one-pass jobs read each distinct reference once per stripe and the two-pass B
picture reads its eight references once per stripe and its current blocks twice, as
Traffic with passes states. The one-pass B picture reads half the reference bytes of
its comparison. Every run with boundaries stays within 2% of its comparison. The
one-pass B picture (eight searches on four windows) and the pair with pairing set
(two passes over both pictures, each with the windows of one comparison job) match
their comparison inside the stripes. The second pass of that pair and the comparison
job with the same four windows both run at 65.0 to 65.4 cycles per search in the
stripes after the first (66.3 to 67.1 before the hold), which the median of 64.00 does
not show. The passes of four searches on one picture (the P picture, the B picture
with two per list, both passes over eight pictures and both passes of the pair with
pairing clear) now run at 64.00 in every stripe, where they ran at 65.1 to 65.3
before the hold, so all three tests pass. The figures are from ``make test`` with
``FILTER='^top_perf_refs_'`` on commit e49c763. The 10-bit and aggregating
configurations were not measured. In the test runner of ``make test`` the tests took
128, 155 and 134 CPU seconds on a shared machine.

Aggregation unit testbench
--------------------------

``tb_wme_agg`` drives wme_agg alone and plays ime. It walks each job in the walk
order, gives every block a region and a 16x16 SAD for every region vector from a
seeded hash or a directed pattern (all equal, a single minimum, mirrored ties), and
streams the beats at full rate, one per cycle with no gap inside a pass and often
none between passes. Its own model computes the area records from the specification,
and every record is checked field by field, each (job, search, area) exactly once,
with the last flag on the job's final record only. The runs cover every residue of
bw and bh modulo four, regions up to 1,225 candidates, back-to-back passes of one
search (so the same vector streams a cycle apart), single-vector and empty
intersections, four searches in flight, jobs with and without aggregation, aborts in
mid-stream and long stretches of write backpressure. It prints its own counters (empty
intersection, list below four, a repeat of one vector within three cycles, right and
bottom edge closes, four searches open) and fails when one of them is zero. ready_o
must stay high while passes start at least 32 cycles apart, and may drop in a dense
phase of short passes, where the test checks that no search starts while it is low.
At the smallest regions, with one pass every two cycles, it must stay high and no pass
may wait, in two jobs back to back of every residue of bw and bh modulo four (bw 8 to
11, bh 4 to 7).

Jobs with further references are walked in passes of up to four searches, each
search with its own record field, member and pass end on its beats, and a third of
the random jobs draw them. The testbench plans the passes by the search limit alone,
because the window limit only decides which index groups share a pass, and the unit
sees nothing of windows. A directed phase runs six such jobs, among them two with
two passes of four members each, and checks its own pass plan before it streams. The
records of searches in a later pass must match the model like those of the first,
which shows that each pass finds the state of its members free, and the counter of
such records must not be zero.

Bi-prediction unit testbench
----------------------------

``tb_wme_bip`` pairs list 0 and list 1 by picture, reference index and block in its
own model, not by the order of the stream. Besides random jobs with up to four
references per list, it sends blocks with two index pairs in a row, list-1 searches
without their list-0 partner, list-0 searches without theirs and four pairs, and it
counts the bi-predicted records against the number these blocks must give.

Scheduler unit testbench
------------------------

``tb_wme_sched`` drives wme_sched alone and plays ctl, mvp, swm, cur and ime. Its
ctl fetches a ring of jobs into the table with their producers, present searches and
pass plans, and answers the parameter port one cycle after each request, with random
values in every other cycle. The plans come from the testbench's own planner, written
from Passes in the interface specification. For every pass the testbench orders the
members, assigns the windows by the sharing rule, averages the centres that its mvp
returns and expects every stripe request, fill command, block command and search
field by field, in order. Each run starts with directed jobs: the one-stripe window
layouts of release 1.2, and then the specification's examples of further references
(the eight-search B picture in one pass and, with aggregation, in two; the B picture
on eight references; the five-reference pair with pairing set and clear; the merged
pair with eight passes; three and four searches on one reference with the two centre
examples), each after or before a job without further references, and a consumer
whose only producer is named by a table search. A third of the random jobs then draw
further references, half of them with producers named by their table searches only,
so passes meet producers, watermark stalls and the abort. A stripe whose producers
are ready must be requested within 40 cycles, except while the request may wait for
the walk (architecture, Next-stripe fills): behind a stripe on four windows until the
walk has passed block column ``6 - span``, and for a pass on four windows until the
walk reaches the stripe before it. The window stage's divider is checked against integer division
over its whole input range before the run. The testbench fails when a directed case
was not walked or when none of its passes held eight members, loaded during the
previous pass's walk, shared a centre among three, five, six or seven members, or
waited for a producer of table searches only.

Reading of the specification
----------------------------

Where the interface specification leaves a choice, the model takes the following
reading, and the tests depend on it:

* Pairing joins a search of picture A with the first search of picture B on the
  same reference address; searches within one picture are never paired. This gives
  the same pairs as the rule the specification now states.
* A producer whose completion carries any of status bits 1 to 3 makes its consumers
  report source failed, whether it comes earlier or later in the ring. Bit 4 alone is
  not passed on. The scoreboard still leaves the records of such a consumer unchecked,
  because its predictors come from records that the model cannot know.
* Every current block reads four tiles, with tile addresses clamped to the
  picture, so blocks of the last row reread the last tile row. A 10-bit block
  reads its LSB tile as a fifth burst.
* The predictor bytes lie between the distinct source records a search needs over
  the job and the sum over stripes of the records each stripe needs.
* The merged flag changes the range limit and the window count of validation;
  traffic is counted per window as for an unmerged job.
* Reserved descriptor bits have no reason code and are ignored.

Running the suite
-----------------

The suite runs at two levels. ``.ci/run`` runs at every landing on main and has to
pass within the 120 minutes that CI allows, on machines that differ per core by two
to three times and may have only 2 cores. ``make regress`` runs at every release
sign-off, outside CI like ``make pnr``, and a release needs both to pass. Both fail
on any failure that the failing-tests section of the known issues does not list.

=================  =============================================================
Target             Runs
=================  =============================================================
``make lint``      Verilator -Wall and slang on the shipped build (every landing)
``make elab``      the structural check of synthesis (every landing)
``make test``      every test of ``dv/tests_landing.list`` in the simulator, then
                   ``dv/perf/project.py`` on the five 8-bit ladder measurements
                   (every landing)
``make coverage``  line, branch and cover point coverage in Verilator over the same
                   list, less the performance runs (every landing)
``make formal``    every job of ``dv/formal`` (every landing)
``make mutants``   the 74 rows of the mutant table that have a test (every landing)
``make regress``   every test of ``dv/tests.list`` in the simulator with the
                   projection of all 15 measurements, coverage over the full list
                   (``COVERAGE_ALL=1``), the check of the per-landing list and the
                   proofs of the four proved mutant rows (release)
=================  =============================================================

The per-landing list holds every test that the rule below picks, with its line as
in ``dv/tests.list``:

1. Every test that is not a top-level test, so every unit test and the model's
   self-test.
2. The measurements of the four targets on the 8-bit ladder (throughput projection,
   occupancy, Level C+ and pairing traffic) at their full lengths:
   ``top_perf_top_41``, ``top_perf_top_c_42``, ``top_perf_top_nopair_43``,
   ``top_perf_small_44`` and ``top_perf_occupancy_45``.
3. Every test that a row of the design review names, in full or as a suffix after a
   full name (``top_order_late_error_105`` and ``_106``), that took at most 60 CPU
   seconds in the coverage run. Performance and range runs and runs at 32 bursts are
   left to ``make regress`` even where a row names them.
4. Then, going through the other top-level tests from the one with the most CPU
   seconds in the coverage run to the one with the fewest, each test that reaches a
   point that no test already in or still to come reaches. Every point of ``rtl/``
   that a test's data names counts, hit or not, so that the totals stay the same, and
   a test's cover points count when it passed. Range runs are tried first, so that
   they stay out wherever other tests reach their points. A test that leaves no data
   (the failing shapes of the known issues end before Verilator writes it) adds
   nothing to the figures and stays out.

The list therefore reaches and names every line, branch and cover point that the
full list reaches, and ``make coverage`` gives the figures of the full run.
``dv/coverage/select_tests.py`` writes it (``make landing-list``) from the coverage
folder of the last ``make regress`` (``build/regress/coverage``), and its header
names the commit of that run. ``make regress`` ends with the check that the list
still does all this: it fails when a point that the full list reaches is reached by
no test of the per-landing list, when a unit test is missing from it or when one of
its lines differs from ``dv/tests.list``. A new test goes into ``dv/tests.list``,
and into the per-landing list when ``make landing-list`` picks it after the next
``make regress``, which the check demands if the test reaches a point of its own.

Every job of both levels (a test, a compile, a coverage build, a proof, a mutant)
stops after 15 minutes (``JOB_TIMEOUT=900`` in the Makefile) and then fails.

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
its own. The script fails when a test does not build or pass, when line or branch
coverage of ``rtl/`` is below 90%, or when a cover point of the table in Features and
tests is never hit (below).

Two groups of tests are left out of the coverage run (``COVERAGE_SKIP`` in the script):
the performance tests (``top_perf_*``) and the top-level tests at 32 read bursts, which
need a build of their own. Both repeat the traffic of shorter tests, and together they
took 56% of the CPU time of the run's tests, not counting the builds. On commit b507370,
the results merged with and without them gave the same lines (987 of 994), branches
(1,064 of 1,080) and cover points (137 of 137). ``make regress`` still runs them all in the
simulator. ``make coverage`` runs the coverage part of the per-landing list and
``make regress`` runs every other test as well (see `Running the suite`_).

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

Measured by ``make coverage`` with ``COVERAGE_ALL=1`` on commit af7b9a1, over every
test of the list that passed, less those left out above; the 42 tests that ``.ci/run``
keeps give the same figures in every row:

=======  =================  =================
Unit     Line               Branch
=======  =================  =================
agg      100.0% (161/161)   98.6% (140/142)
bip      100.0% (24/24)     100.0% (20/20)
common   100.0% (22/22)     100.0% (38/38)
ctl      100.0% (166/166)   99.5% (201/202)
cur      100.0% (49/49)     100.0% (58/58)
fme      95.4% (247/259)    93.5% (159/170)
ime      100.0% (173/173)   94.8% (110/116)
mvp      100.0% (81/81)     98.9% (174/176)
rdma     100.0% (14/14)     100.0% (40/40)
sched    100.0% (121/121)   99.3% (133/134)
swm      100.0% (135/135)   98.6% (146/148)
top      100.0% (1/1)       none
wdma     100.0% (31/31)     100.0% (68/68)
Total    99.0% (1225/1237)  98.1% (1287/1312)
=======  =================  =================

fme lost points when its views moved out of sad: ``wme_fme_views`` reaches 5 of its 10
lines and 3 of its 10 branches, and every point it misses lies in ``pick`` or a level
function, whose arms end in ``return`` (see above); sad misses 7 lines of the same
kind in its level-0 copy of ``pick`` and its partition-size function.

On the RTL of release 1.3 (commit 3562e2c), ``make coverage`` without ``COVERAGE_ALL``
ran the 68 tests that the skip list and ``dv/coverage/repeated.txt`` leave, the new
``top_refs_*`` tests among them. ``repeated.txt`` still comes from the release 1.2 run
above, so it may leave out a test that now reaches a point no other test reaches. The
run hit every cover point, so it was not redone with ``COVERAGE_ALL``. The three
``tb_wme_ctl`` tests (``unit_ctl_s3``, ``unit_ctl_refs_1`` and ``unit_ctl_refs_2``)
are not in the figures: the compiler needed over 10 GB for the largest file that
Verilator writes for that testbench, even unoptimized, and was stopped on the shared
machine. ctl is measured by the top-level tests alone. ``unit_wdma_s3`` ran again
after a fix to its abort case, and its data replaced that of the failed run. Seven
tests failed as the failing-tests section of the known issues lists, and their data
are merged as the script merges them. Every cover point of Features and tests was
hit (173 of 173):

=======  =================  =================
Unit     Line               Branch
=======  =================  =================
agg      100.0% (160/160)   98.6% (140/142)
bip      100.0% (25/25)     100.0% (22/22)
common   100.0% (22/22)     100.0% (38/38)
ctl      97.7% (217/222)    94.1% (269/286)
cur      100.0% (49/49)     100.0% (58/58)
fme      95.4% (247/259)    93.7% (163/174)
ime      100.0% (173/173)   94.8% (110/116)
mvp      100.0% (81/81)     98.9% (174/176)
rdma     100.0% (14/14)     100.0% (40/40)
sched    99.3% (134/135)    98.8% (170/172)
swm      100.0% (135/135)   98.6% (146/148)
top      100.0% (1/1)       none
wdma     100.0% (62/62)     100.0% (128/128)
Total    98.7% (1320/1338)  97.2% (1458/1500)
=======  =================  =================

Of the units that release 1.3 changed, sched misses the window centre of eight
searches that share one window and the divisor of six, both in
``wme_sched_window``, and the arm of ``slot_in_flight`` that finds a slot in flight.
agg and mvp miss only arms of functions that end in ``return``.

On commit 0c45565 the coverage step of ``make regress`` (``COVERAGE_ALL=1``) ran all
245 tests that the skip list leaves, ``tb_wme_ctl``'s among them, with two jobs at a
time: 238 passed and the seven shapes of the known issues failed as listed. Those
seven end before Verilator writes their data, so no run counts their points. The run
measured lines 98.8% (1,328 of 1,344), branches 98.3% (1,478 of 1,504) and 173 of 173
cover points, with 3,142 CPU seconds in the tests, its last build done after 1,483 s
and its tests after 3,093 s. The per-landing list was chosen from that run. Its
coverage part is 68 tests with 385 of those CPU seconds, and ``select_tests.py
--check`` found that it reaches all 5,833 points (points named, points hit and cover
points) that the 245 reach. The per-unit figures:

=======  =================  =================
Unit     Line               Branch
=======  =================  =================
agg      100.0% (160/160)   98.6% (140/142)
bip      100.0% (25/25)     100.0% (22/22)
common   100.0% (22/22)     100.0% (38/38)
ctl      98.2% (218/222)    99.3% (284/286)
cur      100.0% (49/49)     100.0% (58/58)
fme      95.4% (247/259)    93.7% (163/174)
ime      100.0% (173/173)   94.8% (110/116)
mvp      100.0% (81/81)     98.9% (174/176)
rdma     100.0% (14/14)     100.0% (40/40)
sched    100.0% (141/141)   99.4% (175/176)
swm      100.0% (135/135)   98.6% (146/148)
top      100.0% (1/1)       none
wdma     100.0% (62/62)     100.0% (128/128)
Total    98.8% (1328/1344)  98.3% (1478/1504)
=======  =================  =================

Cover points
~~~~~~~~~~~~

The cover points named in Features and tests are counted by the testbench class
``wme_cover`` (``dv/tb/wme_tb_cover.svh``). Verilator's covergroups report no coverage,
so every point is a plain counter, and each top-level test ends with one line
``cover: NAME HITS`` per point, in the simulator and in Verilator alike. The class
gathers its hits in three ways:

* A monitor samples both bus ports, the interrupt line and reset every cycle. It counts
  backpressure on each channel, read beats that return ahead of an older burst or while
  another burst is part delivered, write responses eight or more cycles after their
  last data beat, and error responses, which it classes by address: the descriptor and
  completion rings from the ring registers software wrote, and otherwise the source
  fields, references and current pictures of the jobs handed to the scoreboard, in that
  order. From the register port it takes the abort, INIT and CLEAR_COUNTERS writes,
  doorbells and the bits seen in reads of STATUS, IRQ_STATUS and FAULT_STATUS.
* Each job handed to the scoreboard is analysed from its descriptor and the model's
  result, and its points are counted when its completion entry has been checked. The
  shape of a job (modes, sizes, ranges, predictors, ties) counts only when its records
  were compared as well, so a job with a read or write error counts its status and
  reason but not its shape, and a job dropped by an abort or a reset counts nothing.
* For clamps, saturation and ties the analysis recomputes from the model's own
  functions. Predictors are compared with the range around the centre the model used,
  and stripe centres are averaged again and compared with their clamp. For ties the
  integer search and both fractional passes of every partition are repeated, and the
  best candidate is compared with every candidate of equal cost to record which part
  of the key decided.

Some points depend on state the ports only show indirectly. The descriptor ring is
counted full when a doorbell leaves DESC_SIZE - 1 entries between DESC_PROD and the
entry after the last completion written. The completion ring is counted full when a
completion response leaves CMPL_SIZE - 1 entries unread behind CMPL_CONS. An abort is
classed by what is outstanding at the port in the cycle its CTRL write is accepted.

The tie analysis repeats the model's search, so it stops after 1,000,000 candidate
evaluations in a test (``+cover_tie_budget=N`` changes the limit) and the test prints how
many block searches it covered. The performance tests (``perf_*``) default to 50,000
evaluations, about the first 37 of their 4,208 block searches in perf_small, so they
count ``tie_magnitude``, ``tie_vertical``, ``tie_horizontal`` and ``tie_fractional`` only
in those searches. With the full limit perf_small used 395 s of CPU time against 328 s
with no tie analysis (``+cover_tie_budget=0``), and 296 s with the 50,000 limit. The three
runs shared a heavily loaded machine, so the figures differ by more than the tie work
alone explains.

``run_coverage.sh`` adds up the hits of every test that passed and writes them to
``build/coverage/summary.txt`` with the tests that hit each point. It fails when a point
of the table has no hit, when a test prints a point the table does not name or when a
test that prints cover lines is named in no row, and it lists the tests named in a row
that hit none of its points. The same sum over a run of
``dv/run_tests.sh`` is given by
``dv/coverage/summarize.py --logs DIR --results DIR/results.txt --plan doc/test_plan.rst``.

Measured in the simulator over the 85 top-level tests of ``dv/tests.list`` other than
the six performance tests and the nine ``range_*`` tests. All 85 passed and hit all 137
cover points, and the tie analysis covered every block search in them. The same cover
lines were checked in Verilator on irq, flat_costs, mutual_producers and
reset_midtraffic, with the same job points as in the simulator. ``make coverage`` was
not run again in full, so the line and branch figures above are from its previous run.
The points ``stride_padded``, ``gop_level_mid`` and ``pred_saturated`` are reached only by
the directed tests cover_stride, cover_gop_mid and cover_pred_sat.

CI run time
-----------

``.ci/run`` runs every target at once under ``make -j`` on the cores that ``nproc``
gives. Since the suite was split into the per-landing list and ``make regress`` (see
`Running the suite`_), it aims at 40 minutes on 2 cores and about 15 on 8, so that a
machine up to 2.5 times slower per core still passes within the 120-minute limit, and
no single job may take more than 15 minutes. The figures below are from ``.ci/run`` on
fresh clones with an empty HOME (``env HOME=$(mktemp -d) CI=true``); on 2 cores it ran
under ``taskset -c 0,1``, where ``nproc`` gives 2.

On commit 96ff513 ``.ci/run`` passed every target on 2 cores in 42 minutes 37
seconds with 5,104 CPU seconds (4,812 user, 292 system), while other work ran on
the other six cores (a load average of 4 to 7 with this run). That is 2 minutes 37 seconds over the aim. The run is
bound by its CPU time, since both cores were busy throughout:

=================  ============  ===================================================
Target             Done after    CPU seconds and jobs
=================  ============  ===================================================
``make formal``    21 min 10 s   8 jobs, 929 s of wall time, swm's bounded check
                                 524 s and agg's proof 237 s of it
``make coverage``  23 min 6 s    8 builds (tb_wme_top 462 s of wall time, ctl 177 s,
                                 fme 189 s), the last done after 1,002 s, and 68 runs
``make mutants``   27 min 46 s   the 74 rows with a test, which took 263 s run alone
                                 on one core
``make test``      42 min 37 s   115 tests in 2,156 s, the five measurements 840 s of
                                 them (``top_perf_top_c_42`` alone 200 s)
=================  ============  ===================================================

The test target is the largest share, because each top-level test with a ``+test``
of its own pays for compiling the code it reaches (20 to 30 CPU seconds) and the list
holds about 70 of them. Alone on one core of a quiet machine, ``top_random_11`` took
36 CPU seconds from a fresh compile cache and ``top_perf_top_41`` 140. The coverage
measured the figures of the full run (lines 1,328 of 1,344, branches 1,478 of 1,504,
173 of 173 cover points).

Changes for this run, none of them a check:

* The per-landing list replaces the full list in ``make test`` and ``make
  coverage``.
* The four proved mutant rows (m18, m29, m30 and m77) run in ``make regress``. Alone
  on one core they took 157, 118, 97 and 567 s, and m77 peaks at 5.8 GB.
* Coverage builds of every testbench but ``tb_wme_top`` are unoptimized. Alone on
  one core ``tb_wme_fme`` then took 241 CPU seconds (37 in Verilator, 204 in the
  C++) and ``unit_fme_s1`` ran in 20 s; at -O1 the build had taken 425 s of wall
  time in a run of two jobs at a time, which is no exact comparison.
* A coverage build compiles its C++ with ``JOBS`` compiles outside make's job slots.
  Inside them, on 2 cores, ``tb_wme_top``'s build got a single slot beside the tests
  and reached its 15-minute limit, because its C++ alone takes 690 CPU seconds
  (611 user, 79 system, on one core).
* Coverage starts its builds first, the build with the longest runs first, and
  ``.ci/run`` starts coverage and formal ahead of the other targets.

No 8-core run was made, because the other cores were in use. From the CPU time and
the longest chain of jobs we expect about 15 minutes on 8 cores: the 5,104 CPU
seconds need 11 minutes on eight cores that scale perfectly, and the longest jobs are
swm's bounded check (524 s) and the coverage chain of ``tb_wme_top`` (about 55 s of
Verilator, the C++ spread over the cores, then its runs). ``make regress`` on a2e9bc6, which adds
the chroma submodules, their unit tests and the top-level chroma tests, took 35 minutes
8 seconds on 8 cores with nothing else running, and 15,759 user and 817 system CPU
seconds. Its simulator runs counted 8,717 CPU seconds in 287 tests (268 passed, 19
known failures), and its coverage over the full list measured lines 99.0% (1,533 of
1,549), branches 98.3% (1,664 of 1,692) and 173 of 173 cover points. The four proved
mutant rows were equivalent. The check of the per-landing list failed on 784 points of
the chroma submodules that only their unit tests reach, because the list predated
them. ``make landing-list`` wrote it again from that run (75 tests in its coverage
part, 122 in all), and the check then reached all 6,617 points.

Earlier runs
~~~~~~~~~~~~

The runs below are from before the split, when ``.ci/run`` aimed at half an hour on 8
cores and under 100 minutes on 2.

On commit 6e7bd20 ``.ci/run`` passed on 2 cores in 94 minutes 57 seconds, while
other jobs (layout, equivalence, a coverage run) used the machine's other cores, with
11,340 CPU seconds (10,820 user, 520 system). The test target took 5,455 CPU seconds
in its 233 tests, 1,784 of them in the 14 performance runs, and its 17 compiles 5
CPU seconds by the runner's count. The coverage target took
2,311 CPU seconds in its 214 runs and its 16 Verilator builds 3,160 seconds of wall
time (tb_wme_top 636, tb_wme_ctl 564, tb_wme_reset_x 479, tb_wme_fme 453). The
coverage runs repeat the test target's tests one for one in Verilator, less the
performance and 32-burst runs. The coverage builds, the mutants, formal, lint and
elaboration took the other 3,574 CPU seconds. On 8 cores the last
full run before these changes (d07284d, with a layout on three of the cores) took
34 minutes 29 seconds.

What changed, none of it a check:

* The simulator's runs and compiles take one thread each.
* A simulator run ends at its 20th error. A killed mutant had printed up to 3.8 GB of
  failed assertions and spent its time on that, and a CI run once filled its disk
  (about 12.4 GB of build folders, most of it mutant logs); the test and coverage runs
  now also drop their compiles when they are done.
* Coverage builds compile the per-cycle code at -O1 and the rest unoptimized: 486
  CPU seconds for tb_wme_top against 621 with Verilator's -Os, with the same run time
  (133 against 137 s for top_review_agg_rate_253).
* The 960x540 performance runs stop after 188 of 540 rows (below).
* Coverage leaves out the tests of ``dv/coverage/repeated.txt``: 172 of the 214 whose
  every line, branch and cover point, and every point they name, the other 42 reach.
  ``dv/coverage/select_tests.py`` wrote the list from a run of all 214 on commit
  af7b9a1 (the RTL of this release), and the 42 alone gave the same figures per unit
  and file, lines 1,225 of 1,237, branches 1,287 of 1,312 and all 159 cover points.
  That saves 1,877 of the 2,280 CPU seconds of coverage runs and the builds of ten
  testbenches that only left-out tests use. The left-out tests still run in the
  simulator in ``make test``, but no longer a second time in Verilator. A test added
  later is not in the list and so runs in coverage; ``COVERAGE_ALL=1`` runs all, and
  the list has to be made again when the RTL or the tests change its figures. The
  per-landing list and the check of ``make regress`` have since replaced it.

With these, on commit 7c275df, ``.ci/run`` passed on 2 cores in 71 minutes 32 seconds
with 8,570 CPU seconds (8,196 user, 375 system), under the limit with 28 minutes to
spare, and on 8 cores in 20 minutes 42 seconds with 9,808 CPU seconds. Its build folder peaked at 2.5 GB on 2 cores
(sampled every 20 s). The test target took 5,668 CPU seconds, and the coverage target
ran its 42 tests and six builds, the last build done after 28 minutes.

On commit fb488d1, with fme's lane samples registered and mutant m77 proved by the
equivalence checker on every run, ``.ci/run`` passed every target on 2 cores in 74
minutes 59 seconds, on cores of their own while layout and equivalence runs used four
others. The test target counted 5,849 CPU seconds in its tests, the coverage target's
last Verilator build ended after 1,682 s and its runs after 2,121 s, and the proof of
m77 took 412 CPU seconds and 5.5 GB in a run of its own. On 6 cores, beside other
work, aaab96a (the same RTL without m77's row) passed in 25 minutes 38 seconds with
5,964 CPU seconds in the tests. The 2-core time stays above the 50 minutes that
would leave room for a machine twice as slow per core, which the known issues list.

On commit 6ddc4a5 the test runner and the coverage build changed as below, and
``.ci/run`` passed every target on 2 cores (``taskset -c 0,1``) in 87 minutes 12
seconds, while simulations of other work kept the machine's other six cores busy (a
load average of 15 to 30). The test target counted 6,625 CPU seconds in its tests,
2,311 of them in the performance runs, and the coverage target's last Verilator build
ended after 1,621 s (tb_wme_top 842 s, tb_wme_fme 430 s, tb_wme_ctl 224 s) and its
runs after 2,268 s. The same 20 tests that took 690 CPU seconds in the fb488d1 run
took 893 that morning with the old runner, so the two totals do not compare
directly. The samples below were run side by side instead.

What changed, none of it a check:

* The simulator keeps the code that a run compiles beside the image in its cache
  folder, and only later runs of the same test gain from it. Sharing one folder
  among every test of a testbench left most runs paying for a fresh compile or more.
  The runner now gives the lines of one testbench and ``+test`` a copy of the image
  of their own and runs them one after another. On 14 top-level tests (three such
  groups and four single tests), run side by side on one core each, the CPU time went
  from 444 to 239 s. ``top_fill_random_145`` to ``147`` took 5 to 8 s each after
  ``top_fill_random_144`` instead of 31 to 72 s, ``top_hang_lead1_u3c1u3_154`` 3.9 s
  after ``+lead=0`` against 12.1 s alone. Single tests and the performance runs
  gain nothing: ``top_perf_top_c_42`` took 161 s after ``top_perf_top_41`` and 179
  s alone, ``top_perf_agg_top_47`` 167 s after both and 159 s alone.
* The ctl testbench keeps ``field()`` a call in the coverage build. Inlined at each
  of its uses it gave 105 MB of C++, now 20 MB, and the build takes about 180 CPU
  seconds on one core against about 500. Its coverage data for ``unit_ctl_s3`` is the
  same line for line as in the fb488d1 run.
* The mutant runs start the equivalence proofs first (m77, then the eqy rows), so the
  longest job no longer comes last.

Kept as they were, with the reason:

* The simulator's build thread (Flow tools). Without it the same 20-test sample,
  two at a time through ``dv/run_tests.sh`` on cores 0 and 1, did not finish. Its
  first two runs, measurement tests that took 158 and 189 CPU seconds with one build
  thread, had used 650 CPU seconds each after 11 minutes, where the whole sample
  had taken 893 CPU seconds in 447 s with one build thread.
* The engine of the slot table's bounded check. Run alone on one core, bitwuzla
  reached step 14 of 20 in 81 s, where yices was at step 10 after two minutes,
  boolector at step 9 after 43 s and ABC's bmc3 at step 10 after 46 s with each step
  taking 2.6 times the one before. Measured again later on an 8-core machine, bitwuzla
  passed depth 20 in 8 min 8 s (487 CPU seconds), with ``--syn`` in 8 min 2 s and
  with ``--nopresat`` in 10 min 17 s. yices and boolector, and on the filled pointer
  assertion alone bmc3 and btormc, were stopped far behind it. The check is now five tasks of depth 20, one for the
  refill and placement assertions and one per bank of eight slots for the filled
  pointer assertion. They took 34 s to 1 min 58 s each and 289 CPU seconds together,
  and the whole formal target 6 min 59 s on two cores. The figures are in Formal
  checks, section Run time of the slot table's bounded check.

The 960x540 performance runs (``perf_small``, ``perf_agg_small``, ``perf_small10``)
stop after 188 rows, because their cycles per search are the same in every stripe.
Run in full (540 rows) on the same commit, with the top-rung runs of the same ``make
test``, ``dv/perf/project.py`` printed every figure the same to its last digit: 326.00
cycles per search at 960x540, a ladder load of 81.8% (aggregation off and on) and
82.2% (10-bit), and the same busy ratio and traffic savings. The three runs took 595
CPU seconds in full and 181 at 188 rows. The top-rung runs keep all 720 rows, because
their Level C+ saving and occupancy change with the stripes per job.

Netlists
--------

Two checks run on netlists rather than RTL. ``make equiv UNIT=...`` proves each
unit netlist of ``make pnr`` equal to the RTL of the unit, with the two RAM macros
compared at their pins. It proves in ``mode: replace`` after two reset cycles, and
lets a value that the RTL leaves open (an x default of a case or a read past the end
of an array) take any value in the netlist. The rebuilt synthesized netlist must come
out byte for byte the same as the one layout started from, so the RTL that a proof
names is the RTL of the netlist. ``make gl NETLIST=...`` runs the full-size netlist of
``make synth`` in the simulator with the kit's cell models and no timing, from
unknown state.

==========================  ==============================================================
Run (make gl)               Check
==========================  ==============================================================
gl_one_block_4              one_block test at seed 4 over the netlist, against the model
gl_reset_x                  reset from unknown state over the netlist: every control output
                            low during reset and known on each of the 200 cycles after it
rtl_reset_x                 the same over the RTL (also ``top_reset_from_x_1`` in the list)
rtl_macros_one_block_4      one_block test over the RTL with the macros in place of the
                            behavioural arrays, as synthesis builds it
gl_agg_one_area_220         agg_one_area test at seed 220 over the netlist, against the model
gl_depth_one_block_300      depth_one_block test (a 10-bit job) at seed 300 over the netlist,
                            against the model
gl_refs_b_two_502           refs_b_two test (a B picture with two references in each list)
                            at seed 502 over the netlist, against the model
==========================  ==============================================================

The control outputs are the master port's AWVALID, WVALID, ARVALID, BREADY and RREADY,
the register port's AWREADY, WREADY, BVALID, ARREADY and RVALID, and ``irq_o``. Reset is
low from time zero for eight cycles, with the bus inputs x for the first four. The
macro models in ``dv/gl`` read and write on the rising clock edge and hold their read
data until the next read. They return x for a read of a word written at the same edge,
and x on an enable or an enabled address spoils the read data or the whole memory, so
a netlist that relies on either shows it.

Measured by ``make gl`` on the netlist of ``make synth`` from the RTL of adc567f
(ctl's counter clear and fetch mends; 2,064,547 cells, 349,296 of them registers),
with the testbench of that commit: all seven runs pass. gl_one_block_4 passed all 262
checks in 51 s of wall time with a peak of 4.0 GB, gl_agg_one_area_220 all 663 in
26 s, gl_depth_one_block_300 all 290 in 67 s with 4.5 GB, gl_refs_b_two_502 all 861
in 40 s, gl_reset_x in 6 s with 2.9 GB, and rtl_reset_x and rtl_macros_one_block_4
passed. On the netlist of release 1.3
(3562e2c; 2,064,208 cells, 349,281 of them registers) all seven runs passed too.
gl_one_block_4 passed all 262 checks in 47 s of wall time with a peak of 4.9 GB,
gl_agg_one_area_220 all 663 in 39 s, gl_depth_one_block_300 all 290 in 53 s,
gl_refs_b_two_502 all 861 in 33 s with 4.4 GB, gl_reset_x in 9 s with 2.9 GB, and rtl_reset_x and
rtl_macros_one_block_4 passed. On the netlist of release 1.2 as
last changed (6665be1, with fme's lane samples registered in sad and in each view;
2,005,092 cells, 336,933 of them registers): all six runs pass. gl_one_block_4 passed
all 262 checks in 36 s of wall time with a peak of 4.7 GB, gl_agg_one_area_220 all
663 in 29 s, gl_depth_one_block_300 all 290 in 32 s with 4.7 GB, gl_reset_x passed in
7 s with 2.8 GB, and rtl_reset_x and rtl_macros_one_block_4 passed. On the netlist of
fa67371 (views split from sad; 1,963,739 cells, 325,541 of them registers) all six
runs passed as well, gl_one_block_4 in 52 s with a peak of 3.9 GB. The netlist of the RTL before the views were split
(1,955,748 cells) passed all six as well, as did the netlist of the
commit before the window memory's flop arrays registered their read address, and the netlists of earlier releases passed the runs they had.
rtl_macros_one_block_4 failed at first. The record queue of wdma has eight entries
but enough bits for the register-file macros, and the RAM wrappers took the macro's
7-bit address from bits 6 to 0 of a 3-bit address, so the simulation wrote and read x
addresses. Synthesis had tied the missing bits to 0 on both ports, which is why the
netlist passed. The wrappers now zero-extend the address, and
rtl_macros_one_block_4 passes all 262 checks. A copy of the netlist with
``irq_o`` driven from a register without reset failed gl_reset_x, which shows that the
check sees an unknown output.

Measured by ``make equiv`` on the routed netlists of ``make pnr`` of release 1.2. In
every unit the synthesized netlist was rebuilt byte for byte from the RTL named in the
check: the RTL of 6e63809 for the units laid out from it, and that of 4a344de for
wme_swm, wme_fme, and again for wme_cur, wme_agg and wme_wdma, whose netlists the
wrapper parameter of 4a344de leaves as they were. wme_agg was laid out and checked
again on the RTL of 67acddd, with its order and data queues, and its earlier times on
6e63809 and 4a344de are in parentheses.

=========  ============  ================
Unit       Result        Checker time
=========  ============  ================
wme_rdma   proved        6 s
wme_wdma   proved        6 s (4 s on 4a344de)
wme_cur    proved        16 s (14 s on 4a344de)
wme_ctl    proved        21 s
wme_sched  proved        22 s
wme_bip    proved        23 s
wme_mvp    proved        36 s
wme_agg    proved        39 s (59 s, 46 s on 4a344de)
wme_ime    proved        103 s
wme_swm    proved        722 s
wme_fme    inconclusive  32 s and 239 s; 42 s and 340 s
=========  ============  ================

These are the routed netlists of the RTL of this release, wme_swm's from its second
layout, which missed the clock. wme_swm and wme_ime were laid out and proved again
after ime's window read request was timed as a register output: swm in 206 s and
ime in 52 s. wme_fme is now laid out and proved by six pieces, each against its RTL
with the same submodules as boxes on both sides:

======================  ===========  =========================================
Piece                   Result       Checker time
======================  ===========  =========================================
wme_fme_select          proved       14 s
wme_fme_filter          proved       121 s (112 s and 147 s before)
wme_fme_views_level1    proved       109 s (116 s before the sample registers)
wme_fme_views_levels23  proved       154 s (141 s before the sample registers)
wme_fme_top             proved       401 s (387 s before)
wme_fme_sad_top         proved       30 s and 141 s in two steps (59 s and 206 s
                                     before the sample registers)
======================  ===========  =========================================

The views and sad's piece were laid out and proved again on 6665be1, in which each
registers its own lane samples, and filter, select and fme's top on fb488d1, whose
fme RTL is the same. The table gives these runs.

sad's piece is proved through its synthesized netlist, as wme_fme was: the routed
netlist against the synthesized one register by register, then the synthesized one
against the RTL. Its routed netlist set against the RTL at once had given no answer
within the hour. Both its second and third layouts were proved; the table gives the third, the one
that ``syn/layout`` reports.
The views have no reset; their first run stopped before the check because the job
named one, and the job now names a reset only where the module has one. The ten smaller units were checked with the script's
defaults of two threads and a 10 GB budget, most of them beside a layout run. wme_swm
took 722 s against 47 s in release 1.1, most of it in the search over the 81,920 flops
of its low arrays. wme_fme is checked in two steps: its routed netlist against the
synthesized one, register by register, and the synthesized netlist against the RTL,
with a size limit of 2^28. The first step proved in both runs. The second gave no
answer in both: the checker stopped on its memory budget after 239 s (four threads,
18 GB) and after 340 s (three threads, 21 GB), while its resident size stayed below
8 GB, so the limit that ran out is probably the size limit, which the 10-bit
reference would exceed; that was not confirmed. In release 1.1 the same check proved
in 23.5 minutes with a peak of 14.4 GB. The known issues list the miss.

Each run also synthesizes the unit again, which takes from a few seconds to about
six minutes for wme_fme.
A copy of the routed wme_cur netlist with the buffer of ``cur_cmd_ready_o`` changed to
an inverter was found not equivalent in 167 s.
