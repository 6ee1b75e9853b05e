Watzmann-ME architecture
========================

Watzmann-ME is built as ten units around one in-order search pipeline. ``wme_ctl``
owns the registers and the job table, ``wme_sched`` walks the current job and issues
searches, and each search then passes through ``wme_mvp`` (predictors), ``wme_ime``
(integer search), ``wme_fme`` (fractional search) and ``wme_bip`` (bi-prediction) to
``wme_wdma``, which writes its record. ``wme_swm`` and ``wme_cur`` hold the reference
windows and current blocks that the search engines read, and ``wme_rdma`` serves all
reads. Nothing reorders searches after sched, so every unit on the search path sees
searches in walk order, and a unit can tie its bookkeeping to that order instead of
tagging it.

::

   AXI4-Lite --> ctl --job table--> sched --stripe--> mvp --search+preds--> ime --> fme --> bip --> wdma --> AXI4 W
                  ^                   |                 ^                     ^  ^     |                 |
                  |                   +--window cmd--> swm ---19x16 region----+  |     +--24x4 region----+
                  |                   +--cur cmd-----> cur ---current block------+
                  +--descriptors--+   |
                                  rdma <-- tile, block and record reads --> AXI4 AR/R

The rest of this page is written for a designer joining the team. The external
behaviour is specified in the interface specification; this page explains how the
units produce it and fixes the rules of every link between units.

Walk order
----------

sched walks a job stripe by stripe and, in a stripe, column by column. In one column
the order is top block, bottom block (Level C+), then picture A before picture B, then
list 0 before list 1, so bip sees both lists of a block back to back. With pairing
off, a pair job is walked twice, all of picture A and then all of picture B.

Windows are rings of 16-column slots, eight per window or sixteen when two windows
are chained. A ring is named by its first window. Fills of a ring are numbered by a
16-bit sequence number that counts up over every stripe command of that ring, from
zero after reset or abort. Fill k of a ring goes to slot ``k mod capacity``. sched
keeps the same count, so it can give every search the sequence numbers of the
leftmost and rightmost tile columns of its range.

Link rules
----------

Every link is a valid/ready handshake carrying a struct of ``wme_pkg``, except where
the table says otherwise. A valid stays high with its payload stable until ready.
Every unit flushes its work while ``abort`` is high, accepts nothing new, and raises
``idle`` once it holds no work and expects no data.

.. list-table::
   :header-rows: 1

   * - Link
     - Rule
   * - ctl to all, job table
     - ``job_entry_t`` per slot. An entry is fixed from fetch to retirement. ``runnable``
       means validated and ready to be considered; an invalid job is ``done`` and
       ``failed`` at once and is never started. ctl also resolves each producer offset
       to a ring index (modulo DESC_SIZE). Units look up job fields by slot.
   * - sched to ctl and wdma, job start
     - A one-cycle pulse with the slot. wdma clears the slot's watermark. ctl works out
       the source-failed status itself when it writes the completion, because every
       producer has finished by then.
   * - clients to rdma, read requests
     - One 64-byte burst per request, with the job slot for error attribution and a
       12-bit tag of the client's own.
   * - rdma to clients, read beats
     - Valid only, no ready: a client sinks one beat every cycle. Beats of one burst
       arrive in order (``beat`` 0 to 3); bursts interleave. During abort beats are
       discarded. An error response is delivered with ``error`` set and also reported
       once per burst on ``read_error`` with its slot (not for ctl's own reads).
   * - sched to mvp, stripe request
     - One per stripe and walk, with the searches of that walk. mvp answers each with
       one ``stripe_center_t`` in order, after it has fetched and stored the stripe's
       source vectors. sched sends a stripe request only once the stripe's producers are
       ready. mvp holds the vectors of at least two stripes.
   * - mvp to sched, stripe centre
     - Clamped integer centres of each search in the mask. sched forms shared centres
       of a pair itself.
   * - sched to swm, window command
     - One per stripe and ring: reference, picture geometry, first tile column (may be
       negative), tile column count, first window row in picture rows (may be
       negative) and row count. swm fetches the in-picture tiles and writes replicated
       pixels for the rest. A command for a ring whose windows were used by a ring of
       another layout starts filling only after that ring has issued its last fill.
   * - swm to ime, filled sequence
     - Per ring, the number of leading fills complete (modulo 2^16). A search may read
       its range once ``seq_right`` is below it.
   * - fme to swm, release
     - After fme has read the last pixels of a search that carries ``release_valid``,
       it sends that search's ring and ``release_seq``: fills below it may be reused.
   * - ime and fme to swm, region reads
     - Valid only, one request a cycle, in ring coordinates (column 0 to 255 across a
       chained pair, window row 0 to 79). Data returns ``SwmImeLatency`` or
       ``SwmFmeLatency`` cycles later. Fills never stall either port.
   * - sched to cur, block command
     - One per block and picture. cur returns blocks to ime in command order; ime pops a
       block for each search with ``cur_new`` and reuses it otherwise.
   * - sched to mvp to ime, search
     - ``search_t`` as issued; mvp adds the clamped integer predictors and the cost
       predictor. ``row_end`` marks the last search of a stripe in the final walk and
       carries the number of block rows complete after it.
   * - ime to sched, done
     - One pulse per search when ime has finished with the window for it.
   * - ime to fme to bip to wdma
     - One result per search in order. ime's vectors are quarter pel (integer times
       four). fme carries the current block and its 16x16 prediction to bip.
   * - wdma to ctl, job done
     - When the write response of a job's ``last`` record arrives, with the job's
       write error and cost sums. Watermarks move on the response of each ``row_end``
       record.
   * - ctl to wdma, completion
     - One completion entry write; its response comes back on ``completion_done``. An
       entry whose address is accepted during an abort goes out with zero strobes and
       gets no ``completion_done``; ctl takes the units going idle without it as the
       drop.

Units
-----

wme_ctl
~~~~~~~

ctl decodes AXI4-Lite accesses into the register file, fetches descriptors two
bursts at a time into a free job table entry (``wme_ctl_fetch``), validates them, and
writes completion entries in ring order once a job is done and the completion ring
has room. ``wme_ctl_history`` keeps the run number, layer and failure status of the
last 32 fetched descriptors in fetch order, which serve the producer rule of
validation and the source-failed status of a completion. The run number steps
whenever a descriptor's group differs from the one fetched before it, so comparing
run numbers tells whether two entries lie in one unbroken group.

A job's completion also waits until every producer it names with a positive offset
is done, because those producers complete after it in ring order and a late read
error there must still mark it source failed. Such a producer has always started
before its consumer, so the wait ends.

When the table is full, no job is in flight and sched reports that no entry can
start, ctl fails the oldest job with reason 12. sched's flag lags the table by three
cycles, so ctl waits four cycles in that state before it acts; nothing in the table
can change meanwhile, which keeps the outcome independent of timing. Counters are
64-bit, split into two 32-bit halves so that no stage carries more than 32 bits, and
count events from the units.

wme_sched
~~~~~~~~~

sched picks the next job by the start rule, assigns windows (one per search, except
that a search of picture B shares the window of a search of picture A on the same
reference when pairing is on; chained when a walk has at most two windows and a
range above 32 or is merged), requests stripe centres from mvp up to two stripes
ahead, sends window and block commands, and issues searches. A producer that has
left the job table counts as started, because ctl retires an entry only after its
completion. The next job starts once the previous job's last stripe request has been
accepted. Two job contexts hold the jobs in flight, each stage reads the context of
the stripe it works on, and a context is freed after its job's last search and block
command. The stripe look-ahead runs across the job boundary, so the next job's
predictor reads and first fills overlap the previous job's last stripe; a boundary
costs about 270 cycles at 20 blocks wide (``top_perf_top_41``).

wme_rdma
~~~~~~~~

rdma arbitrates the four clients round robin, gives each burst a free ARID from a
free list, and remembers client, tag and slot per ID. Returning beats go straight to
the client by ID; there is no reorder buffer.

wme_swm
~~~~~~~

swm holds four windows of 80 rows by 128 columns in two copies. The IME copy is
16 row banks by 4 column banks of 8-pixel words, so any 19x16 region reads in one
cycle. The FME copy is 4 row banks by 4 column banks and returns a 24x4 region a
cycle. Each slot has its own state (free, filling, valid) and owner ring, which is
what lets a merged job be followed directly by a job with a different window map.

wme_cur
~~~~~~~

cur fetches the four tiles of each current block ahead of the walk, replicates
pixels past the right and bottom edges, and hands whole blocks to ime in order.

wme_mvp
~~~~~~~

mvp reads the source records of a stripe, scales the vectors (spatial by the rung
ratio, temporal by picture distance through a reciprocal table), averages the
primary predictors into the stripe centre with a per-job reciprocal of the block
count, and later attaches the rounded and clamped predictors to each search.

wme_ime
~~~~~~~

ime evaluates four horizontally adjacent candidates a cycle with 1,024 absolute
differences, a carry-save tree to the sixteen 4x4 sums and on to the nine partition
SADs, and nine running minima keyed by the ordering key of ``wme_pkg``. A search is
its predictor pass and then its refinement region. The next search's predictor pass
is issued before the current refinement only when its region is already filled, so
ime holds two current blocks and two sets of minima. The current blocks are flops,
not RAM, because the SAD stage reads all 2,048 bits of a block every cycle.

wme_fme
~~~~~~~

fme runs the half-pel passes of all four partition levels and then their quarter-pel
passes, 64 cycles a search, from half-pel planes computed by the separable filter and
double-buffered across searches. It keeps the winning 16x16 prediction for bip.

wme_bip
~~~~~~~

bip holds the list-0 prediction of a block until its list-1 search arrives, averages
the two, adds the two vector costs, and packs every search's record.

wme_wdma
~~~~~~~~

wdma queues records and completion entries, writes them on one AXI ID, counts write
responses per job, keeps the written-row watermark of each job slot, and sums the
costs reported in the completion entry.
