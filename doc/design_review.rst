Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each row is a failing case they worked through, the fix
the plan now carries, and the test or run that covers it. "Not yet covered" means
no test in the suite shows the case yet.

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
       cycles); half-pel planes of every level held and double-buffered.
     - Not yet covered
   * - 2
     - 32 read bursts at 300 cycles deliver 6.7 bytes per cycle against about 9.4 needed
       by top-rung pair searches, so the ladder projects above 100% of 480 MHz.
     - high
     - 64 read bursts in flight by default as a configuration field, ID width to match;
       the interface specification states the departure and the figures at 32.
     - Not yet covered
   * - 3
     - IME issued the next search's predictor pass before the current refinement; at a
       stripe boundary the next region's slots were held by the current search, so
       IME waited on itself (single-window P at ±24 by ±12, merged P at ±96).
     - high
     - Issue early only when the next region is filled, otherwise refine first; IME
       holds two current blocks and two sets of minima.
     - Not yet covered
   * - 4
     - Pair (P8, B4) with B4's temporal source on P8's own field: the stripe waits for
       rows only it can write, or reads a stale field.
     - high
     - Validation fails a source that is one of the job's own record fields; the
       workload takes B4's temporal predictor from the previous GOP.
     - Not yet covered
   * - 5
     - A merged P job followed directly by a paired B job: the B job claimed slots freed
       by the P ring before its last fill, and both jobs stopped.
     - high
     - Slots of a ring with fills left stay with it; a ring of another layout starts
       filling only after that ring has issued its last fill; ownership per slot.
     - Not yet covered
   * - 6
     - Ring listing a group top layer first: the lowest unstarted job's producer was not
       yet fetched, its field was taken as complete and stale predictors came back
       with an OK status; a failed producer could leave its consumer waiting.
     - high
     - Producers named by ring offset (-15 to +3); a job starts when its producers have
       started; watermark wait for producers in flight; failure history gives a
       source-failed status.
     - Not yet covered
   * - 7
     - Abort with a record's write address accepted and its data stalled: the data was
       never sent, so abort done hung or the next burst's data landed one record off;
       a valid could also be withdrawn.
     - high
     - Valids held until handshake; data sent for every accepted write address (zero
       strobes if dropped); abort done only when address, last-beat and response
       counts agree.
     - Not yet covered
   * - 8
     - Window centre far outside the picture (GOP-16 distances, fast pan): no tile of the
       window is fetched and replication has no source row or column.
     - high
     - The centre is clamped so every block column's range and the window rows overlap
       the picture.
     - Not yet covered
   * - 9
     - Read error or abort with searches waiting on slots, fme holding a slot and bip
       holding a list-0 prediction: the next job hangs or averages a stale prediction.
     - high
     - A failed job runs to its end with the data that arrived; abort flushes every unit
       (slots invalidated, bip cleared, tags freed); abort done only when all units
       are idle.
     - Not yet covered
   * - 10
     - DECERR on a completion entry write was turned into a job failure whose completion
       failed again, or was counted as a response that moved the index over an old
       entry.
     - medium
     - Errors on descriptor reads and completion writes are faults: no retry, indices
       unchanged, fault register, interrupt, halt until the rings are reinitialized.
     - Not yet covered
   * - 11
     - Two 32-bit adds in a stage, lambda times the table sum, and a four-way compare with
       the running minimum in one stage do not fit 2.08 ns at the slow corner.
     - medium
     - One carry-propagate add above about 16 bits per stage, carry-save SAD tree, lambda
       times table precomputed per job, pipelined reduction, multiplies in their own
       stage.
     - Not yet covered
   * - 12
     - Ranges of ±33 to ±48 on one window: the region and the fme lag fill the ring, the
       new slot's fill is exposed and the array is about 29% busy.
     - medium
     - Jobs with at most two distinct references and a range above ±32 get chained
       windows.
     - Not yet covered
   * - 13
     - The 85% target leaves under three cycles per top-rung search for stripe starts,
       bip handoff and level switches.
     - medium
     - Every fme cycle budgeted within 64 per search; stripe-start fills prefetched
       during the previous stripe's last columns.
     - Not yet covered
   * - 14
     - Sixteen jobs fill the completion ring while the interrupt handler is late; job 17
       overwrites entry 0 and job 1's status is lost, because the plan had no read index
       from software.
     - high
     - CMPL_CONS written by software; the block holds the next entry while the ring is
       full and shows COMPLETION_FULL.
     - Not yet covered
   * - 15
     - Entry 0 (layer 1) names entry 1 as its spatial producer and entry 1 (layer 0) names
       entry 0 as its temporal producer; both offsets are in bounds, neither starts, and
       the engine stops with no error.
     - high
     - Validation also fails a negative offset naming an entry of the same group whose
       layer is not lower (reason 12).
     - Not yet covered
