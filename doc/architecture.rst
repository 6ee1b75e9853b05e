Watzmann-ME architecture
========================

Watzmann-ME is built as eleven units around one in-order search pipeline. ``wme_ctl``
owns the registers and the job table, ``wme_sched`` walks the current job and issues
searches, and each search then passes through ``wme_mvp`` (predictors), ``wme_ime``
(integer search), ``wme_fme`` (fractional search) and ``wme_bip`` (bi-prediction) to
``wme_wdma``, which writes its record. ``wme_swm`` and ``wme_cur`` hold the reference
windows and current blocks that the search engines read, and ``wme_rdma`` serves all
reads. ``wme_agg`` takes the 16x16 SADs of ime's refinement regions and sends the
area records of the large partitions to wdma. Nothing reorders searches after sched,
so every unit on the search path sees searches in walk order, and a unit can tie its
bookkeeping to that order instead of tagging it.

::

   AXI4-Lite --> ctl --job table--> sched --stripe--> mvp --search+preds--> ime --> fme --> bip --> wdma --> AXI4 W
                  ^                   |                 ^                     ^  ^     |                 |
                  |                   +--window cmd--> swm ---19x16 region----+  |     +--24x4 region----+
                  |                   +--cur cmd-----> cur ---current block------+
                  |                   |                                   ime --SADs--> agg --area records--> wdma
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

The rings of a stripe rotate. The window stage of sched keeps a pointer to the ring
where the next stripe starts. An unchained walk of n windows puts window k on ring
``pointer + k`` and moves the pointer to ``pointer + n``. A chained walk starts on the
first even ring at or after the pointer, puts window k on ``first + 2k`` and moves the
pointer to ``first + 2m`` for m windows. All ring numbers are modulo 4. For example, a
walk of one window uses rings 0, 1, 2, 3, 0 in turn, a walk of two windows or one
chained window alternates between rings 0 and 1 and rings 2 and 3 (chained, ring 0
and ring 2), and a walk of three windows uses rings 0 to 2, then 3, 0 and 1. A walk of
four windows, or of two chained windows, stays on the same rings. A merged P job whose
last stripe is on ring 2 leaves the pointer at 0, so a paired B job after it starts on
rings 0 and 1.

A chained ring must start on an even window, so the free rings cannot always take a
chained stripe. After a two-window stripe on rings 1 and 2 the pointer is 3 and the
free windows are 3 and 0, but a chained stripe goes to ring 0 and shares window 1 with
the stripe before it. It then waits as under a layout change (see Link rules).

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
       negative), row count and a 7-bit stripe number that counts stripes modulo 128
       from zero after reset or abort. swm fetches the in-picture tiles and writes
       replicated pixels for the rest. swm takes a command only when its own ring
       register is empty and no other ring with fills still to start shares one of its
       windows. Commands are taken in order, so a command only ever waits for a command
       of an earlier stripe. Commands of one stripe are sent together.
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

Next-stripe fills
-----------------

A stripe can start without waiting for its first columns only if they were filled
while the stripe before it was searched. sched sends the window commands of a stripe
as soon as its centres are back, up to two stripes ahead of the walker and across job
boundaries, so the commands are there early. What limits the fills ahead is window
space, and the read port. A ring holds 8 or 16 columns and the current stripe's last
block column holds ``span + 1`` of them, so only the rest can take the next stripe's
first columns of the same ring. With a merged ±96 window (span 12 in a 16-column
ring) that leaves three columns, and the next stripe's first search waits for ten
more column fills after the current stripe's last release.

We use the space that a stripe leaves unused by rotating the rings (see Walk order):

* The next stripe's first windows go to the rings the current stripe does not use.
  A walk of at most two windows uses half the window memory, so stripe t+1 fills its
  own rings while stripe t is searched and can hold its first 8 columns (16 chained)
  before stripe t ends, as far as the read port has room for them. A walk of three
  windows leaves one ring free, which takes the next stripe's first window.
* Where the next stripe's window lands on a ring the current stripe uses, it
  continues that ring's sequence numbers and takes each slot as soon as the current
  stripe releases it, which is what swm already did for same-ring commands. Walks of
  four windows, or of two chained windows, work this way only and keep the
  stripe-start wait they had.

A walk of four windows has a second cost, which comes from the read port. A ring of
eight slots holds ``span + 1`` columns of the stripe's last block column, so the next
stripe can fill only its first ``7 - span`` columns ahead (five at span 2). Its next
``span + 1`` columns start when the stripe before it ends. That is also when mvp frees
a stripe buffer and starts reading the sources of the stripe after next, about 300
bursts for four members at 20 blocks wide. rdma shares the port round robin, so those
reads took half of it from the late columns, and a pass of four searches on four
windows ran at 65.1 to 65.3 cycles per search against 64.00 for the same searches as
jobs of two windows.

sched therefore holds the stripe request behind a stripe on four windows until the
walker reaches block column ``7 - span`` of that stripe, the first that reads the last
late column. A request of a pass on four windows is also not shown to mvp while the
walker is more than one stripe behind it, because once valid it must stay valid, and
mvp would take it at the next stripe start. The source reads then run in the middle
of the stripe, where the port has room, and the centres are back before swm can take
the next stripe's commands (at block column 13 of 20, when the current stripe starts
its last fill in each ring). For example, at span 2 the request goes to mvp 2,560
cycles (five block columns) after the stripe starts. Walks on fewer windows keep their
timing, and so do chained pairs, whose 16-slot rings leave ``15 - span`` columns to
fill ahead.

The next ring belongs to the window stage of sched, not to the job, so the first
stripe of the next job starts on the rings the previous job's last stripe leaves
free, where a ring of the right kind is free (see Walk order). Reset and abort set it
to ring 0 together with the fill counters.

The walker never reads the pointer or the fill counters, because the window stage runs
up to two stripes ahead of it and they belong to a later stripe by then. Instead the
window stage records, for every window command it sends, the ring and the fill count
before the command (the sequence number of the stripe's first column). Once swm has
taken all of a stripe's commands, the stripe goes into a two-entry queue to the walker
with the ring, base sequence number, first tile column, first row and centre of each
of its searches. The walker pops it when it starts the stripe. Abort flushes the
queue.

Fill priority
~~~~~~~~~~~~~

Fills ahead must not slow the stripe being searched, so swm ranks its rings by the
stripe numbers of their commands. An active ring is urgent when no other active ring
holds an earlier stripe, and ahead otherwise. Note that once the searched stripe has
started all of its fills, the next stripe becomes the oldest and its fills urgent,
which is what we want, because they are the next to be read.

Stripe numbers are compared modulo 128, which is exact while the stripes in swm span
fewer than 64 numbers. Commands load in stripe order, and a stripe leaves swm only
when its fills are released, which happens in search order. So every stripe between
the oldest and the newest one in swm either holds a slot (at most 32) or sits in a
ring register without a started fill (at most four), and the span stays below 40.

The ring choice is round robin among urgent rings that can start a fill and, only
when none can, among the rings of the next stripe, which are the ahead rings whose
earlier active rings are all urgent. Tile rows of started fills wait in two queues with
a request generator each, one for urgent and one for ahead fills. The urgent
generator's read goes to rdma first. The ahead generator's read goes only when the
urgent one has none and fewer than half of the read bursts (``Cfg.ReadBursts / 2``,
32 of 64) are ahead reads in flight, so at least half of the read IDs are always left
for urgent fills, current blocks and source records. The cap limits read IDs, not
bandwidth. Once a read is presented it is held until rdma takes it, as the link
requires, except during abort (see below). swm counts its ahead bursts itself from a
tag bit on the request and the last beat of the burst, so rdma stays a plain round
robin and its proofs are unchanged.

A fill in the ahead queue can outlive the reason it was put there. When no active
ring holds an earlier stripe than the fill in the ahead generator, the fill is
promoted: its reads are no longer marked or counted, and it goes before the urgent
generator unless the urgent one works on an earlier stripe. Without this the first
columns of the next stripe, started early, would wait behind its later columns, which
were started after the promotion and went to the urgent queue, and with one-block-wide
pictures the stripe after next could be read before the next one.

Only the next stripe starts fills ahead. A one-window walk leaves three rings free, so
stripes t+1 and t+2 can both wait on free rings while stripe t is searched. If both
took turns in the ahead queue, stripe t+1's first columns would be read after stripe
t+2's, and once t+1 became the oldest its urgent later columns would also pass its
early ones still queued. Stripe t+2 therefore starts filling only once stripe t has
started all of its fills and t+1 is urgent.

Sequence numbers, filled pointers and releases are per ring and need no change. A
ring shared by two stripes runs one sequence and starts its fills in number order.
Fills can complete out of order across the two queues, and the filled pointer moves
only over complete fills. The last search of a stripe on a ring releases every fill
up to and including the stripe's last column (``release_seq = seq_right + 1``), so the
next stripe's fills in the same ring wait only for slot state, and swm holds no slot
once it is idle. With rotating rings a ring sees only some of the stripes, and its
sequence numbers simply skip the stripes in between.

Special cases
~~~~~~~~~~~~~

* Abort flushes both queues, the generators, the ring registers and the ahead burst
  count, and sched clears its next ring and stripe number with the fill counters. A
  read presented when abort rises is withdrawn, because rdma takes no request during
  abort. Beats of fills ahead are discarded by rdma like any other.
* A fill carries the job slot of its command. A read error on a fill ahead is
  reported by rdma with that slot, so it marks the job the stripe belongs to (the
  next job when the fill crosses a job boundary) and never the job being searched.
  The next job has started before any of its commands exist, because its stripe
  request follows its start. The fill still completes with the data that arrived.
* A change of layout between jobs (for example a merged P job on ring 2 followed
  directly by a paired B job on rings 0 and 1, then a merged job again) keeps the
  rule of the window command link. A command whose windows overlap an active ring of
  the other layout is not taken until that ring has started its last fill, and every
  fill waits until its own slot is free, so a ring's slots stay with it until its last
  fill is released. The wait belongs to the command and is decided when swm takes it.
  While it waits, no later command loads, so the ring it waits for cannot take a later
  command in the meantime, and a command in a ring register waits only for its own
  slots. One-stripe jobs in orders such as one window, three windows, one chained
  window, three windows, or one chained, four unchained, two chained, therefore
  cannot deadlock. The wait at such a boundary is the same as before the change.
* The last stripe of the last job has nothing after it. Its fills are urgent, and
  swm goes idle after its last release as before. The next job started later starts
  on the ring after that stripe's last one.
* A one-block-wide picture has ``span + 1`` columns per stripe, which always fits a
  ring, so on free rings the whole next stripe can be filled ahead.
* A one-block-high picture has one stripe per job, so the overlap can only happen
  between jobs. It does not when the next job's producer is the job before it, as in
  the ladder's lowest-layer-first order, because the consumer's stripe request waits
  for the producer's row writes. Alternation gains nothing there.

Example
~~~~~~~

A merged P job at ±96 by ±24 on a picture 20 blocks wide, Level C+, has
``rx_tiles = 6``, ``span = 12`` and 32 tile columns per stripe of 80 rows (20 tile rows a
column). Stripe 0 uses ring 0 (windows 0 and 1) with sequence numbers 0 to 31,
stripe 1 uses ring 2 with numbers 0 to 31, and stripe 2 uses ring 0 again with
numbers 32 to 63. While stripe 0 is searched, stripe 1 fills ring 2 with its
columns 0 to 15 as ahead reads, as far as the port has room. When stripe 0's fills
have all started, stripe 1's fills become urgent (the queued ones are promoted) and
stripe 2's command loads into ring 0, where its fills wait for the slots that stripe
0 releases.

The read port decides how much of stripe 1 is ready when stripe 0 ends. A stripe
reads 32 columns of 1,280 bytes and 40 current blocks of 256 bytes, 51,200 bytes or
3,908 cycles at the port's 13.1 bytes per cycle (64 bursts, 300-cycle latency). With
searches of 64 cycles the stripe's 40 searches take 2,560 cycles, so this job is
port-bound at about 65% busy, and stripe 0 leaves room for only about two of stripe
1's columns. Stripe 1 then waits for about 11 columns (about 1,075 + 300 cycles),
against ten columns after stripe 0's last release before the change (200 bursts,
12.8 KB, about 985 + 300 cycles), so for this job the change removes little. The
wait is gone only when a search takes at least 98 cycles, and the same budget limits
one reference at ±48 by ±24 (17 bytes per cycle needed, 77% at most) and Level C at
±48. The shapes that gain are those whose reads fit the port but whose rings were
full at the stripe start, such as jobs with one or two unchained windows.

Measured
~~~~~~~~

The figures below were measured by ``make test`` at 300-cycle latency with random
write backpressure, before and after this change. The later ones also include the
integer search's double-buffered cost table, which accounts for most of the job
boundary.

.. list-table::
   :header-rows: 1

   * - Test
     - Shape
     - Before
     - After
     - Read port bound
   * - ``top_perf_top_41``
     - top rung, Level C+, paired
     - 64.0 cycles per search, 271-cycle job boundary
     - 64.0, 7-cycle boundary, 93.6% busy
     - 100%
   * - ``top_perf_top_c_42``
     - top rung, Level C, three windows in most jobs
     - 69 to 73 cycles per search
     - 72.1, 83.7% busy
     - 92.8%
   * - ``top_perf_top_nopair_43``
     - top rung, pairing off
     - 69 to 73 cycles per search
     - 64.0, 92.4% busy
     - 100%
   * - ``top_range_merged96_65``
     - merged ±96 by ±24
     - 51.7% busy
     - 66.4% busy
     - 79.0%
   * - ``top_range_p48_61``, ``_p40_63``, ``_p33_64``
     - one reference, ±48, ±40, ±33 by ±24
     - 69.8%, 69.5%, 69.7% busy
     - 70.8%, 70.8%, 70.9% busy
     - 79.0%
   * - ``top_range_b48_62``
     - two references, ±48 by ±24 (two chained windows)
     - 80.1% busy
     - 79.4% busy
     - 90.5%

Ten-bit samples
---------------

A job with ``depth10`` set reads every picture as two planes: the MSB plane in the
tile format of 8-bit pictures and an LSB plane of 16-row tiles behind it, whose
beat q covers exactly MSB tile row 4 ty + q. From the fills onwards every sample is
10 bits wide (``wme_pkg::pixel_t``) at both depths. An 8-bit job's samples are the
bytes zero-extended, so its SADs, filters, averages and records are those of release
1.1 bit for bit, and no unit on the search path needs to know the depth except fme,
whose clip depends on it. The depth adds no cycle to a search.

ctl decodes ``depth10`` from word 0 bit 23 into the job table, and no validation rule
depends on it. sched copies the bit into the job context when the job starts, and
each stage takes it from the context it already reads: the window stage for fills,
the block walk for cur commands and the walker for searches. Next-stripe and
next-job fills are issued from the context of the stripe they fill, so a fill for
job B sent during job A's last columns carries B's depth. mvp passes the search
through unchanged.

Window fills
~~~~~~~~~~~~

A 10-bit fill reads the slot's MSB tiles and then the LSB tiles that cover its rows,
from the same request generator and without a gap, so an aligned 80-row fill takes
25 reads in 25 cycles. The command decode computes the first LSB address,
``L + (first row / 16) * S``, in the same setup steps as the MSB address, with a
second multiplier. The read tag marks the plane in its former spare bit, so 8-bit
tags are unchanged. Each LSB beat holds the low bits of four rows of 16 samples. The
write side puts those four rows at once into four row banks, so LSB beats are taken
at one a cycle like MSB beats, and rows outside the window are dropped lane by lane.

A slot still completes by counting events. A 10-bit fill expects its MSB beats, its
LSB beats and every repeated row twice, once per plane, so the slot turns valid only
with the last of them, whichever plane that is. Edge rows are repeated per plane
from the beat that carries picture row 0 or H - 1. The edge columns that paint pad
slots keep both planes, so replication always copies whole samples. An 8-bit fill
reads no LSB tile, and its MSB beats write the zero-extended byte into both planes,
which also clears low bits that an earlier 10-bit fill left in the slot.

Both window copies keep their high banks. The low bits sit in two banks per row
bank, holding words of 32 samples from the even and odd 32-column groups, because a
19- or 24-column region spans at most two such groups. A slot owns half a word and
the RAMs have no write mask, so each low bank is two 32-bit arrays. The IME copy's
64 low arrays (40 x 32) stay flops by the wrapper's rule, while the FME copy's 16
(160 x 32) take two register files each. Reads keep their two-cycle latency. The
read address reaches the copy late in its cycle, and flop arrays that selected their
word in that cycle left swm's layout 54.9 ps short of the clock at the slow corner,
so the flop arrays register the address and select the word in the rotation cycle,
as a register file does inside.

Current blocks
~~~~~~~~~~~~~~

For a 10-bit block cur reads a fifth burst, LSB tile (bx, by) at ``L + by * S + bx``.
Stage A forms the tile row ``ceil(H/4) + by`` in one add, stage B multiplies it by
the stride beside the MSB row product, and the issue stage sends the LSB burst after
the four MSB tiles. Its beats go to a buffer of their own, four 128-bit words per
slot (4,096 bits, so flops). A 10-bit slot is complete at 20 beats instead of 16,
whatever the return order. The readout keeps its timing: each row cycle reads the
MSB row and its LSB word together and joins the samples before the right-edge
replication, so the replicated value is the whole sample. Rows past the bottom edge
take their low bits from the clamped source row, which always lies inside LSB tile
(bx, by).

Search engines
~~~~~~~~~~~~~~

The SAD array keeps its shape and stages. Each of the 1,024 lanes forms a 10-bit
absolute difference and the carry-save tree grows by two bits: the 4x4 sums reach
16 * 1023 in 14 bits, the 8x8 sums 64 * 1023 in 16 bits and the 16x16 SAD 261,888 in
18 bits, so the widest carry-propagate adds are the 18-bit 16x16 sum and the 20-bit
cost add, one per stage. A block cost stays below 2^19, which ime asserts at its
result.

fme's filter sums stay exact. The horizontal and vertical sums take 21 bits with
sign and the diagonal sums 32 bits with their rounding term. Both kinds of tree are
built from one partial product per tap bit, so the wider sample widens the 64
operands but keeps their number and the five compressor levels. The clip belongs to
the search: fme holds ``search_t.depth10`` with the rest of the search from accept,
and every window read's tag carries it through the filter. Each row is clipped to
0..255 or 0..1023 by its own search, even when the next job's first rows follow the
last rows of a job of the other depth through the pipeline. bip forms
``(P0 + P1 + 1) >> 1`` with an 11-bit sum, its SAD stays below 2^18 and the bi cost
below 2^19.

agg's map entries hold the sum of four 18-bit SADs in 20 bits, so a map word of four
searches is 80 bits and still takes two register files side by side. The 64x32
sums take 21 bits and the area costs 23. The record keeps every release 1.1 field in
place and puts bits 22:21 of partition p's cost at 486 + 2p. For example, a 10-bit
area of white against black has a 64x64 SAD of 4,190,208, and with lambda 4095 and a
full cost table its cost is 4,320,736, so its bits 22:21 read 2.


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

sched picks the next job by the start rule, which looks at the producers of all
sixteen searches of every job, and walks the job one pass at a time as ctl planned it.
A job without further references has one pass, or two (picture A, then B) when it is a
pair without pairing, so it walks exactly as before. A pass is loaded like a job: into
the free one of two contexts, as soon as the previous pass has had its last stripe
request accepted and the context's previous pass has issued its last search and block
command. Only the first pass raises job start. The load orders the pass's searches
into members (picture, then reference index, then list), reads each member's
parameters from ctl one per cycle, and assigns the windows as the parameters come
back. A member without further references in the job gets a window of its own, except
that a search of picture B joins the first untaken window of picture A on the same
reference when pairing is on. With further references every member on one reference
joins the same window. A pass has at most eight members and four windows. Stripe
requests wait for the last member's sources, which arrive while the first stripe's
producer needs are worked out, so a pass of up to four members starts as fast as a
job did.

The window stage takes one centre per member from mvp and gives each window the
floored mean of its members' centres, ``16 * floor(sum / (16 n))`` in x and
``4 * floor(sum / (4 n))`` in y. For n of 1, 2, 4 and 8 this is a shift, so jobs
without further references keep their timing. For 3, 5, 6 and 7 one more cycle per
window goes through a reciprocal divider, exact over its whole input range (checked
exhaustively in ``unit_sched_s1``). Windows are chained when a pass has at most two
windows and a range above 32 or is merged. sched rotates the rings from stripe to
stripe, passes each stripe's rings and base sequence numbers to the walker, requests
stripe centres from mvp up to two stripes ahead across pass and job boundaries, sends
window and block commands, and issues searches with the member's record address,
index, pass and bi-prediction flags. Only the job's last pass marks row ends, so a
consumer's watermark moves with that pass alone. A producer that has left the job
table counts as started, because ctl retires an entry only after its completion.
With the rings rotating and the integer search's cost table double-buffered, a
boundary costs about 7 cycles at 20 blocks wide (``top_perf_top_41``).

wme_rdma
~~~~~~~~

rdma arbitrates the four clients round robin, gives each burst a free ARID from a
free list, and remembers client, tag and slot per ID. Returning beats go straight to
the client by ID; there is no reorder buffer. rdma does not know which fills are
ahead; swm holds them back itself (see Fill priority).

wme_swm
~~~~~~~

swm holds four windows of 80 rows by 128 columns in two copies. The IME copy is
16 row banks by 4 column banks of 8-pixel words, so any 19x16 region reads in one
cycle. The FME copy is 4 row banks by 4 column banks and returns a 24x4 region a
cycle. Each slot has its own state (free, filling, valid) and owner ring, which is
what lets a merged job be followed directly by a job with a different window map.
The fill sequencer takes a command only when no ring with fills still to start shares
its windows, parks one command per ring, ranks the rings by stripe number, lets only
the next stripe fill ahead, and keeps urgent and ahead tile rows in separate queues
with a request generator each (see Fill priority).

Chroma copy
^^^^^^^^^^^

For a job with the chroma term on, every window also holds the chroma image of its
luma area. ``wme_swm_chroma`` keeps it apart from the luma copies so that it can be
synthesized and laid out as a piece of its own. It holds four windows of 40 chroma
rows by 64 CbCr pairs, and a chained pair of rings forms a merged window of 40 rows
by 128 pairs in the ring coordinates of the luma copies. A slot is one chroma tile
column of 8 pairs, which lies under the slot's luma tile column. The copy is not yet
instantiated in ``wme_swm``, and its file list stands beside swm's own.

The window rows
"""""""""""""""

A stripe window covers the luma rows ``row0 = y0 + cy - Ry`` to
``row0 + num_rows - 1``, with ``num_rows = h + 2 Ry``. Because y0 is a multiple of 16
and cy of 4, row0 is odd exactly when Ry is odd, and num_rows is always even. The
chroma rows of the window are ``floor(row0 / 2)`` to ``floor((row0 + num_rows - 1) /
2)``, which is ``num_rows / 2`` rows when row0 is even and ``num_rows / 2 + 1`` when
it is odd. Validation keeps Ry at 24 or below, so the largest odd range is 23:

.. list-table::
   :header-rows: 1

   * - Level
     - Ry
     - Luma rows
     - Chroma rows
   * - C (h = 16)
     - 24 (even)
     - 64
     - 32
   * - C (h = 16)
     - 23 (odd)
     - 62
     - 32
   * - C+ (h = 32)
     - 24 (even)
     - 80
     - 40
   * - C+ (h = 32)
     - 23 (odd)
     - 78
     - 40

Forty rows is therefore exact, and the copy asserts it at every fill start. Window
row w holds chroma row ``floor(row0 / 2) + w``. For example, a Level C+ stripe at
``y0 = 32`` with ``cy = 4`` and Ry = 23 starts at luma row 13 and holds chroma rows 6
to 45.

Fills
"""""

The fill sequencer starts the chroma part of a slot's fill in the same cycle as its
luma part, with a ``chroma_start_t``: slot, ring, ring position, layout, fill kind,
the numbers of chroma MSB and LSB tiles, the edge flags and the chroma row mapping.
The package function ``chroma_plan`` works the row mapping and tile rows out of the
window command with shifts, adds and compares, so it fits the command decode. With
``Hc = ceil(H / 2)``, ``f = floor(row0 / 2)`` and ``l = floor((row0 + num_rows - 1)
/ 2)`` it gives:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``rows``
     - ``l - f + 1``, at most 40
   * - ``first_tile_row``
     - ``floor(max(f, 0) / 4)``
   * - ``tiles``
     - ``floor(min(l, Hc - 1) / 4) - first_tile_row + 1``, at most 11
   * - ``first_low_row``
     - ``floor(first_tile_row / 4)``
   * - ``low_tiles``
     - at 10 bits ``floor(min(l, Hc - 1) / 16) - first_low_row + 1``, at most 4, else 0
   * - ``offset``
     - window row of the first MSB tile's first row, ``-f`` when f is negative, else
       ``-(f mod 4)``
   * - ``low_offset``
     - the same for the first LSB tile, ``-(f mod 16)`` when f is not negative
   * - ``top_rows``, ``last_row``
     - ``max(-f, 0)`` rows above the picture, window row ``Hc - 1 - f`` of the last
       picture row (at most 63)
   * - ``last_pair``
     - ``floor((W - 1) / 2) mod 8``, the last pair of the last tile column

For each in-picture tile column tx of a slot, the request generator then sends, after
the slot's luma tiles, the chroma MSB tiles ``C + (first_tile_row + t) * S + tx`` for t
from 0 to ``tiles - 1`` and at 10 bits the chroma LSB tiles ``CL + (first_low_row + t)
* S + tx`` for t from 0 to ``low_tiles - 1`` (64-byte units, C and CL as in the
interface specification). Beat k of MSB tile t is chroma row ``4 (first_tile_row + t)
+ k``. Beat k of LSB tile t holds the low bits of rows ``16 (first_low_row + t) + 4k``
to ``+ 3``, one 32-bit lane per row and 4 bits per pair (Cb at the lower two). A
window of 40 rows needs at most 11 MSB and 4 LSB tiles, 10 MSB tiles when f is a
multiple of 4 and 3 LSB tiles when it is a multiple of 16. Each tile is read once per
slot, so the chroma tiles follow the traffic rule of the luma tiles. Pad slots read nothing, and their chroma part starts with the luma pad
fill of the same slot.

The beats reach the copy as ``chroma_beat_t`` (data, beat index, plane, slot and tile
index), which swm decodes from the read tag. swm's tile tag already fills the 12-bit read
tag, so wiring the copy in needs one more bit for a chroma flag, for example a 13-bit
``read_tag_t``.

The write side works like swm's luma write side, with pairs for samples. An MSB beat
is one row of 8 pairs and an LSB beat the low bits of four rows, written at once into
four row banks. Pairs past ``last_pair`` of the right edge column take that pair.
Rows above and below the picture are repeated from the beat that carries chroma row
0 or ``Hc - 1`` through a queue of 8 rows, and slots left or right of the picture are
painted from an edge column of 40 pairs per ring and side, both planes. An 8-bit
fill writes its zero-extended bytes into both planes. The sequencer must therefore
also check the copy's ``repeat_credits_o``, ``edge_ready_o`` and ``pad_ready_o``
before it starts a chroma fill, with the same rules as for the luma write side.

A fill's events are its beats, kept or dropped, and its repeated rows, once per plane
at 10 bits (``4 tiles + 4 low_tiles + repeated rows``), or its rows for a pad fill.
The copy counts them per slot on its own and pulses ``complete_valid_o`` with
``complete_slot_o`` one cycle after the slot's last row write. A read in the next
cycle sees every row of the slot, which the unit testbench checks for every fill.

Ports
"""""

The table gives the ports of ``wme_swm_chroma`` and where swm connects them once the
copy is wired in.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning and connection in swm
   * - ``start_valid_i``, ``start_i``
     - in
     - ``chroma_start_t`` of a chroma job's fill, from ``wme_swm_fill`` in the cycle
       of the luma start, with the same slot, ring, position, layout and kind
   * - ``repeat_credits_o``
     - out
     - free entries of the repeat queue, which a tile fill needs
       ``(top_repeat + bottom_repeat) << depth10`` of, checked by the sequencer beside
       the luma credits
   * - ``edge_ready_o``, ``pad_ready_o``
     - out
     - per ring and side, ANDed with luma's in the sequencer's start condition for a
       chroma job. Fills of a command start in column order, so its left pads start
       before its left edge tile fill and are painted once that fill completes, and
       its right pads start after its right edge tile fill. An edge tile fill waits
       for ``edge_ready_o`` of each edge side it has, and a left pad for
       ``pad_ready_o`` of its ring
   * - ``beat_valid_i``, ``beat_i``
     - in
     - chroma beats (``chroma_beat_t``) split from the fill beats by the read tag,
       one a cycle, no ready
   * - ``complete_valid_o``, ``complete_slot_o``
     - out
     - one pulse per chroma fill, when every chroma row of the slot is written, to
       the slot table
   * - ``read_valid_i``, ``read_i``, ``read_data_o``
     - in, in, out
     - fme's chroma port (``chroma_read_t``, ``chroma_region_t``), data
       ``SwmFmeLatency`` cycles after the request
   * - ``flush_i``, ``busy_o``
     - in, out
     - abort, which drops every chroma fill and beat in flight, and a busy flag
       for swm's ``idle``

Slot validity
"""""""""""""

With the copy wired in, a slot of a chroma job is valid only once its luma rows and
its chroma rows are all written, whichever burst returns last. The slot table keeps
a chroma-pending bit per slot, set at the start of a chroma fill and cleared by the
copy's completion pulse, and a slot goes from filling to valid when its luma event
count has run out and that bit is clear. A luma job's fills start with the bit
clear, so its slots turn valid exactly as today. A slot still returns to free only
through a release after it was valid, so no chroma beat can be in flight when the
slot is taken again.

Storage and reads
"""""""""""""""""

fme's chroma engine reads one region of 12 pairs by 4 rows a cycle with a
``chroma_read_t`` and gets a ``chroma_region_t`` two cycles later. Rows wrap in the
40-row ring and columns in the ring of 64 or 128 pairs.

Rows go to five row banks by row mod 5 (a constant table), so four consecutive rows
meet four different banks, also across the wrap from row 39 to row 0, because 40 is a
multiple of 5. Each row bank has eight blocks of five rows. The MSBs sit in four
column banks of 4-pair words (64 bits), word w of a window row in column bank
``w mod 4``, and a region of 12 pairs spans at most four consecutive words. A high
bank then holds 4 windows by 8 blocks by 4 words, 128 words, which is exactly one
128 x 64 register file. A slot row is two words in two column banks. The LSBs of a
slot row (32 bits) are written by beats other than its MSBs, and the register files
have no write mask, so they sit in banks of their own, four per row bank by slot mod
4, because a region spans at most three slots. At 64 words of 32 bits these stay
flops by the wrapper's rule, and, as in the IME copy, their read address is
registered and the word selected in the next cycle. The read cycle takes the row
bank of each region row as a one-hot select and rotates words and pairs into place.

Synthesized alone at 2080 ps at the slow corner with
``tools/synth.sh wme_swm_chroma syn/wme_swm_chroma.f syn/wme_swm_chroma.sdc
build/synth_chroma`` (port budgets of the unit constraints, every input at 900 ps),
the copy gives:

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Registers
     - Macros
     - Area (µm²)
   * - Registers of the top (completion count, slot states)
     - 294
     - 294
     - 0
     - 88.6
   * - Storage and read port (``u_copy``)
     - 41,997
     - 41,977
     - 20
     - 17,744.4
   * - Write side (``u_write``)
     - 10,141
     - 10,141
     - 0
     - 2,969.3
   * - Unnamed gates
     - 152,138
     - 0
     - 0
     - 14,325.4
   * - Total
     - 204,570
     - 52,412
     - 20
     - 35,127.7

The clock is met with 46 ps to spare by synthesis's estimate of layout, which includes
wires, the clock tree and port buffers, and the latest path ends at ``busy_o``. The
table comes from ``syn/area_report.py`` on the netlist with the libraries of ``make
synth`` and ``--prefix u_copy u_write``. The copy has not been laid out. Of the
registers in the RTL, the low banks take 40,960 bits, the edge columns 6,400 and the
slot descriptors 1,344. Most of the area is those flops, since the 20 register files
take 5,504 µm².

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

mvp works on the members of a pass, up to eight, in member order. The stripe
request carries each member's job search number and its sources (spatial and
temporal field, the two distances), so mvp reads nothing per search from the job
table, and the answer gives one clamped centre per member. The buffers are sized for
eight members (spatial 8192 x 32 and temporal 4096 x 32, two of each, in 256 x 32
macros), and a search reads them by its member. A job without further references has
its present searches as members in s order, so its reads keep their addresses and
order.

wme_ime
~~~~~~~

ime evaluates four horizontally adjacent candidates a cycle with 1,024 absolute
differences, a carry-save tree to the sixteen 4x4 sums and on to the nine partition
SADs, and nine running minima keyed by the ordering key of ``wme_pkg``. A search is
its predictor pass and then its refinement region. The next search's predictor pass
is issued before the current refinement only when its region is already filled, so
ime holds two current blocks and two sets of minima. The current blocks are flops,
not RAM, because the SAD stage reads all 2,560 bits of a block every cycle.

The issue stage walks the predictors and then the region rows one cycle ahead of
the reads, so each window read request is loaded into a register and leaves ime with
no logic after it. swm can therefore time the request as a register output (the
400 ps budget of the layout constraints) and give most of the cycle to the address
terms and the buffers to its register files. An abort clears the request at the
next edge, so a request in the first cycle of an abort still reads the window. Its
data are ignored, because the abort also clears the tags that would take them.

The vector cost looks up a per-job table of lambda times the 64 vector-cost entries
(``wme_lambda_table``), which takes 66 cycles to load. ime keeps two banks of it. When
the first search of a new job reaches the head of the command FIFO or the prepared
register, its job's table is loaded into the bank the current job does not use. Each
search carries its bank through the issue context and the evaluation tag to the table
lookup three cycles after its read, so the first search of a job is issued right
behind the last search of the previous one and the pipe never drains at a job start.
A bank is reloaded only once every search that used it has left ime as a result. A
job of one or two searches can therefore still wait for its bank while the job before
it finishes.

wme_fme
~~~~~~~

fme runs the half-pel passes of all four partition levels and then their quarter-pel
passes, 64 cycles a search, from half-pel planes computed by the separable filter. It
keeps the winning 16x16 prediction for bip.

The fetch works in 8-column strips. A 16-wide partition is two strips, an 8-wide one a
single strip, and each strip is read as 24x4 window regions down its height plus the
filter margins (6 reads for 16 rows, 4 for 8). That is 56 reads a search, one a cycle,
in partition order, so level 0 is fetched first and level 3 last. Every read gives
the filter four rows of 16 pixels, from which it forms 9 horizontal, 10 vertical and
9 diagonal samples per row, 112 interpolated samples a cycle. The right strip of a
16-wide partition rewrites two integer and vertical columns and one horizontal and
diagonal column of the left strip with the same values.

Each partition's planes are sized by its shape. A WxH partition holds (W+2)x(H+2)
integer, (W+1)x(H+2) horizontal, (W+2)x(H+1) vertical and (W+1)x(H+1) diagonal
samples, which covers the quarter pass around any half-pel best. The planes of levels 0
and 1 (16x16 and 16x8) have two copies, one per held search. Levels 2 and 3 (8x16 and
8x8) have one copy, because a pass is done with them early enough for the next
search's fetch to refill them in time. The table gives the steady state in cycles
after pass N starts. A fetch step's region request leaves fme one cycle later, and
its planes are written six (integer, horizontal, vertical) and eight (diagonal) cycles
after the step.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Pass N
     - Fetch of search N+1
   * - 0 to 31
     - half-pel, levels 0 to 3
     - accepted at 21, level 0 steps from 23
   * - 32 to 63
     - quarter-pel, levels 0 to 3
     - level 1 steps from 35, level 2 from 51 (first write 57, after pass N's last
       read at 56)
   * - 64 to 78
     - pass N+1 starts at 64
     - level 3 steps from 63 (first write 69, after pass N's last read at 64; last
       write read from 87, before pass N+1's first read at 89)

Two rules keep this exact. A search is accepted only once the pass before it has
reached cycle 21 (``ShareFreeCount``), so a shared plane is never overwritten while
the previous pass can still read it. A pass starts only once its own fetch is 37
steps in (``ReadyStep``), so every plane a pass reads is complete by then. A
simulation check in ``wme_fme_sad`` fails any lane or prediction read of a copy that
its own search has not completely filled. On copies of the RTL, accepting from cycle
19 or starting the pass at step 36 fails that check in ``unit_fme_s1``, while cycle
20 still passes, so the accept rule has one cycle of margin and the start rule none.
A search that arrives at fme up to two cycles after its earliest accept keeps the
64-cycle spacing, and a later one delays the next pass by the difference.

The shared levels have a cost on wide ranges. Their window reads can only come after
the previous pass is done with them, so a search releases its window slot about 29
cycles later than with every plane doubled. On ``top_range_b48_62`` (two references
at ±48 by ±24), simulated on one tree with only fme changed, the array is busy 80.4%
with the earlier filter and doubled planes, 79.6% with this schedule, and 80.1% with
the strip filter but every plane doubled (cycles per search 74.3, 76.6 and 74.8).
``top_range_p48_61`` stays at 70.9% (84.9 and 85.6 cycles per search). Both shapes
are below their target in either case, and doubling every plane again would add
22,192 plane registers.

The vector cost of each candidate is computed per search. Each slot looks up the two
vector-cost table entries, multiplies them by the lambda held with the search and adds
the products, three stages that run alongside the SAD lanes. There is no per-job
table to reload, so a job boundary needs no drain in fme.

Synthesis of ``wme_fme`` alone (the script of ``make synth`` with ``wme_fme`` as the top
and the same 2080 ps clock at the slow corner) gives these figures for the design
before this schedule, with one 17-sample-wide filter and every plane doubled, and
after it. Slack is the synthesis tool's layout estimate.

.. list-table::
   :header-rows: 1

   * - wme_fme
     - Before
     - After
   * - Cells
     - 1,525,390
     - 1,063,728
   * - Registers
     - 145,523
     - 95,483
   * - Plane registers
     - 103,312
     - 63,072
   * - Filter registers
     - 18,715
     - 10,195
   * - Area (um2)
     - 200,645
     - 139,877
   * - Slack at 2080 ps
     - 70 ps
     - 38 ps

For the whole design, ``make synth`` gave 1.88 million cells, 216,000 registers and
303,000 um2 before this change, with 45 ps to spare, and 1,413,303 cells, 165,543
registers and 242,191 um2 after it, with 31 ps to spare. The whole-design figure after
also holds the other changes of the release (next-stripe fills, the
double-buffered cost table of ime and the per-result vector costs of bip).

fme is some 575 um on a side in layout (a core of 330,000 um2 at 40% utilization), and
at the slow corner a wire across half of it costs several hundred picoseconds even
with repeaters. The first layout of the
unit missed setup by 695 ps, on paths where one register or input fanned out over the
whole unit. So every such signal now comes from a register placed near its loads:

- The filter settings (taps, length, shift) are registered where they enter the
  filter and copied once per filter row and stage, with the rounding constant
  decoded ahead. The copies trail the configuration by two cycles, which is safe
  because the filter may only change while the block is idle. The geometry
  registers its filter margin and applies it the cycle after accept.
- The select of the 16x16 prediction is formed in the cycle the level-0 final is
  registered and copied per quadrant of the prediction registers. The lane selects
  are registered in ``wme_fme_select`` once per quadrant and plane view, each as the
  two positions' row and column indices and an active bit, so that every copy drives
  the 64 lanes of one quadrant. An earlier version sent one-hot selects, 50 bits a
  view in place of 13. It left global routing with 36.5% of the die over capacity
  and simulated about three times more slowly.
- Each lane registers the two even positions of its candidate, and the average is
  formed in the difference stage, so the path from a select copy holds only the
  multiplexers. The planes of levels 1 to 3 sit in two view modules inside sad
  (``wme_fme_views_level1`` and ``wme_fme_views_levels23``), which are laid out apart
  from it. Each of the three sources registers its own samples and holds zero while
  the candidate is of another level, and the difference stage ORs the three
  registers ahead of the average. A select copy thus reaches only the multiplexers
  of one source, and the views send their samples from flops. The difference stage
  registers the absolute difference of every lane, and the strip stage adds the 32
  of each 8x4 strip, so the SADs still come four cycles after the candidate. The
  prediction registers its two positions in the same way and averages them a cycle
  later, two cycles after the request.
- While the input ready is high, the held search registers at the write pointer load
  whatever ime offers in every cycle and keep the one accepted. ime's valid arrives
  late in the cycle, and this way it drives none of their enables.
- The result goes into one of two entries, so moving it never waits on bip's ready
  in the same cycle. The credit rule still lets a pass start only when its result
  will find an entry. An output register is loaded from the entries, so bip's ready
  reaches only the output valid and the credits. A result waits a cycle in its
  entry, and the output stays empty for a cycle after each pop, which costs nothing
  at one result in 64 cycles.
- The filter rounds and clips its half- and quarter-pel samples a stage earlier and
  registers the samples, so the plane rows leave the filter from flops. The
  pair sums of the pixel filters carry one more bit to hold the rounding term.
- ``idle_o`` and ``ime_result_ready_o`` are registers. The idle register counts an
  offered ime result as busy, so it is never high while the unit holds or is being
  handed a search, and it rises one cycle late. ctl only ends an abort or a job on
  idle, so a late idle delays them by a cycle. The ready looks a cycle ahead at the
  shared planes and keeps the accept at cycle 21. It can be high in the first cycle
  of an abort, when neither side takes a handshake.

Synthesis keeps the copies apart because they carry the ``keep`` attribute.

Chroma engine
^^^^^^^^^^^^^

``wme_fme_chroma`` computes the chroma term of the fractional passes, the weighted
chroma SAD ``(wc * SADc + 8) >> 4`` of every partition of every candidate-level, and the
8x8 Cb and Cr prediction at the final 16x16 vector for bip. It is a submodule of its own
(``rtl/fme/chroma.f``) and is not yet wired into ``wme_fme``. It runs in step with
select's 64 pass counts, so fme keeps one search every 64 cycles with chroma on. A
search evaluates 68 chroma candidate-levels (the integer best and 16 fractional
candidates of each of the four levels) and the prediction, which we fit into 144
filtered samples a cycle: a wide lane that filters one whole candidate-level (128
samples) a cycle, and a narrow lane of one block row (16 samples) a cycle for the
integer bests and the prediction. Every candidate has its own pair of eighth-pel
phases. What candidates can share is the horizontal sum, which depends only on the
horizontal phase and the integer column base, so each 8-cycle slot first filters
three horizontal planes (one per column of the slot's 3x3 candidate grid) and the
wide lane then filters vertically from them.

Fetch
"""""

The engine holds one copy of its search data per held buffer of fme, written when fme
loads the search (the accept). For each partition it fetches the chroma region around
the integer best that the partition's candidates need. A candidate is within three
quarter samples of the integer best b per axis, so its chroma integer base
``q >>> 3`` is ``(b - 3) >>> 3`` or one above it. The region starts one column and one
row before the lower base and ends two after the upper one.

.. list-table::
   :header-rows: 1

   * - Partitions
     - Chroma size
     - Region (pairs by rows)
     - Reads each
   * - 16x16
     - 8x8
     - 12 x 12
     - 3
   * - 16x8 (two)
     - 8x4
     - 12 x 8
     - 2
   * - 8x16 (two)
     - 4x8
     - 8 x 12
     - 3
   * - 8x8 (four)
     - 4x4
     - 8 x 8
     - 2

That is 21 reads of 12 pairs by 4 rows a search, one a cycle, in partition order. The
cycle after the load works out each partition's region in block-relative chroma
coordinates and its clamping, and the requests leave from the cycle after that. The
last region is written 26 cycles after the load. In fme's steady state the load comes
at count 21 of the previous pass, so the chroma of the next search is ready at count
47, well before its pass starts. ``ready_o`` tells fme, and a pass must not start on a
buffer that is not ready (an assertion in the engine checks it). A search with weight
zero reads nothing and is ready at once. Its terms and its prediction are zero.

Clamping follows the chroma window area of the block, pairs ``floor(xa / 2)`` to
``floor(xb / 2)`` and rows ``floor(ya / 2)`` to ``floor(yb / 2)``. Every region entry
holds the area sample at the clamped coordinates of its own position, so the filters
never clamp. Per partition, the read column is the region's first column clamped so
that the 12 columns read stay inside the area where the area is at least 12 wide
(else it is the area's left column), and each of the 12 region columns selects the
read column that holds its clamped position. Rows are clamped per read in the same
way: the read row is clamped into the area less three, and each of the four region
rows selects one of the four rows read. This is exact because an area is at least
eight chroma rows high. For example, a search with centre x -3 and range 0 has the
area from pair -2 on. Its 16x16 integer best at x -12 (quarter pel) gives region base
``(-12 - 3) >>> 3 = -2`` and a region from column -3, so region column 0 holds the
sample of column -2, as does region column 1. The candidate at -14 (base -2, phase 2)
then takes its tap at column -3 from the area's edge.

Read columns are ring coordinates of the chroma copy: the window's left slot
``seq_left`` times 8 pairs plus ``(16 bx - win_x0) / 2`` and the region column, modulo
64 pairs (128 chained). Read rows are window rows, ``8 by - floor(win_y0 / 2)`` plus the
region row, and never wrap. They are at most 36.

Schedule
""""""""

Slot k of a pass is the half pass of level k for k = 0 to 3 and the quarter pass of
level k - 4 for k = 4 to 7, as in select. Counts are select's pass counts, 0 at the
cycle after the pass start. The horizontal stage of slot k runs at counts 8k to
8k + 7, two region rows a cycle into each of the slot's three planes. The wide lane
takes neighbour n of slot k at count 8k + 8 + n, eight counts after select issues the
same candidate, and its term leaves at count 8k + n + 14. A half slot's planes take the
integer best plus ``-2``, 0 and ``+2`` quarter samples in x; a quarter slot's take the
half best plus -1, 0 and +1, with the half best of level L sampled at count 8L + 31.

.. list-table::
   :header-rows: 1

   * - Counts
     - Horizontal stage
     - Wide lane
     - Narrow lane
   * - 0 to 7
     - half level 0
     - quarter level 3 of the previous search
     - bip prediction of the previous search (to 4)
   * - 8 to 15
     - half level 1
     - half level 0
     - integer best of level 0 (5 to 12)
   * - 16 to 23
     - half level 2
     - half level 1
     - integer best of level 1 (13 to 20)
   * - 24 to 31
     - half level 3
     - half level 2
     - integer best of level 2 (21 to 28)
   * - 32 to 39
     - quarter level 0
     - half level 3
     - integer best of level 3 (29 to 36)
   * - 40 to 47
     - quarter level 1
     - quarter level 0
     -
   * - 48 to 55
     - quarter level 2
     - quarter level 1
     - final 16x16 vector taken by 57
   * - 56 to 63
     - quarter level 3, prediction plane (58 to 63)
     - quarter level 2
     - bip prediction (61 to 68)

So each half slot produces 9 candidate-levels (8 in the wide lane and the integer best
in the narrow lane) and each quarter slot 8, with the narrow lane's spare capacity in
the quarter pass taken by the prediction. The narrow lane reads the integer best from
the middle plane of its level's half slot, whose phase and base are the integer
best's. It starts five counts into the slot and takes rows just after the horizontal
stage writes them. The prediction has a plane of its own, filtered at the final
vector's horizontal phase from the 16x16 region. The integer-best term of level L
leaves at count 8L + 18 and the prediction at count 72.

A half slot's planes depend only on the integer bests and are filtered during that
slot. A quarter slot's depend on the half best of its level, which now includes the
chroma term, and select knows it only after its half compares. The planes of slot k
are overwritten by slot k + 2, one count after the wide lane's last read of them.

Latency against select
""""""""""""""""""""""

Today select issues a candidate at count c, samples its luma SAD at the end of count
c + 5 and compares at c + 6. The half best of level L is known from count 8L + 14, the
quarter pass of level L issues from count 32 + 8L, and the final vectors of levels 0
and 3 are registered at counts 46 and 70.

The chroma term of the candidate issued at c is valid in count c + 14. Select must
therefore hold the luma SAD and the vector cost nine more cycles and add the term
before its compare, which moves every compare nine counts later (to c + 15). The
candidates are still issued exactly as today, so the luma quarter pass of a level does
not wait. It still issues from count 32 + 8L and 64 cycles a search hold. With the
compares nine counts later:

- The half best of level L is known from count 8L + 23, eight counts before the
  engine samples it for its quarter slot (8L + 31) and nine before select's own
  quarter issue.
- The term of the integer best of level L is valid from count 8L + 18 to 8L + 25, too
  late for the first compare of the level (8L + 15). Select folds the integer best's
  chroma-inclusive key in with the level's last half candidate instead (count 8L + 22).
  The key order is total, so the minimum does not depend on the order of the compares.
- The final 16x16 vector is registered at count 55 (fme's copy of select's level-0
  final), and the engine takes it by count 57. This is the tightest point of the
  schedule, two counts of margin, and the engine asserts it.
- The result of a search leaves fme nine cycles later than today. The prediction is
  ready at count 72, before the level-3 final at count 79.

Buffers and widths
""""""""""""""""""

Every store is in flops, because the planes are read 512 taps a cycle.

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Written
     - Read
   * - Regions
     - 2 buffers x 784 pairs
     - by the fetch
     - by the horizontal stage, counts 0 to 63
   * - Wide planes
     - 2 x 3 planes x 16 rows x 8 pairs, 21 bits a sample
     - by slot, two rows a cycle
     - by the wide lane (one slot later) and the narrow lane
   * - Prediction plane
     - 12 rows x 8 pairs, 21 bits a sample
     - counts 58 to 63
     - counts 62 to 69
   * - Held fields
     - 2 x (9 bests, the 8x8 current chroma, weight, depth)
     - at the load
     - to count 74

A region or plane entry of a level holds 16 rows by 16 pairs in two row groups of eight
and two column groups of eight (the 16x8 pair uses the row groups, the 8x16 pair the
column groups, the 8x8 quad both). Unused entries of levels 0 to 2 are not stored.

.. list-table::
   :header-rows: 1

   * - Value
     - Width
   * - Horizontal sum (exact, four taps of 8 bits on 10-bit samples)
     - 21 bits with sign
   * - Half of the vertical sum (two products of 8 by 21 bits)
     - 29 bits with sign
   * - Vertical sum with rounding
     - 30 bits with sign
   * - Absolute differences of four pairs
     - 13 bits
   * - Partition SAD (128 samples at most)
     - 17 bits
   * - Weighted term, at most (63 x 130,944 + 8) >> 4 = 515,628
     - 19 bits, sent as a 20-bit cost

The wide lane's stages are the selects (copied once per quadrant of the block, each
copy driving 16 pairs), the plane multiplexers with the two halves of each vertical
sum, the rounding, shift and clip, the absolute differences summed over four pairs,
the partition sums, and the weighted term. The horizontal stage reads two region rows
and forms the sums of its three planes and 16 pairs a cycle, 96 four-tap sums, and the
prediction plane adds 32 for six counts a search. With the 144 vertical sums, that is
272 four-tap sums a cycle, more than the plan's estimate of about 200, because every
plane covers 16 rows whatever the level needs and the prediction has its own
horizontal sums.

Wiring
""""""

The engine is wired into ``wme_fme`` as follows. Names on the right are fme's, with
the new fields the later step adds in brackets.

.. list-table::
   :header-rows: 1

   * - Port
     - Connects to
   * - ``flush_i``
     - ``abort_i``
   * - ``filter_i``
     - the chroma filter registers (a new field of ``engine_cfg_t``)
   * - ``load_valid_i``, ``load_buffer_i``
     - ``accept``, ``fetch_ptr_q``
   * - ``load_i``
     - ``ime_result_i.search`` (window, ring, block, window origin, centre, depth),
       the job's ranges and [chroma weight], ``ime_result_i.best`` and [the current
       chroma block]
   * - ``read_*``
     - the chroma copy's port of swm (``chroma_read_t``, ``chroma_region_t``, 2 cycles)
   * - ``ready_o``
     - ANDed into ``pass_start`` for ``pass_ptr_q``
   * - ``start_i``, ``start_buffer_i``
     - ``pass_start``, ``pass_ptr_q`` (the same as select's)
   * - ``half_best_i``
     - select's ``half_vec_q`` [a new output of select]
   * - ``final_valid_i``, ``final_vec_i``
     - fme's register of select's level-0 final (``collect_best_q`` of the 16x16
       partition), not select's ``final_vec_o``, which is combinational
   * - ``term_*``
     - select's cost stage, nine cycles after today's; the tags (level, pass, neighbour,
       buffer) must match the candidate
   * - ``int_*``
     - select's integer-best keys, folded in at the level's last half candidate
   * - ``pred_*``
     - the result entry [a chroma prediction and the current chroma block in
       ``fme_result_t`` for bip]
   * - ``busy_o``
     - ORed into fme's ``busy``

Synthesis
"""""""""

The engine was synthesized alone with the script of ``make synth`` at the 2080 ps
clock and the slow corner, on commit d20953f::

  tools/synth.sh wme_fme_chroma rtl/wme.f syn/wme_fme_chroma.sdc build/chroma_synth

Its constraints (``syn/wme_fme_chroma.sdc``) follow the wiring above. Each input
arrives when the fme signal that drives it does, that is at the signal's link time
in the unit constraints of the layout plus 100 ps for the wire between units.

.. list-table::
   :header-rows: 1

   * - Input delay
     - Inputs
     - Driven by
   * - 500 ps
     - ``flush_i``, ``load_buffer_i``, ``start_buffer_i``, ``half_best_i``,
       ``final_valid_i``, ``final_vec_i``
     - registers: abort, ``fetch_ptr_q``, ``pass_ptr_q``, select's ``half_vec_q`` and
       fme's copy of the level-0 final
   * - 900 ps
     - ``filter_i``, ``read_data_i``, ``load_i`` but for the job fields
     - the engine settings, swm's chroma copy and ime's result, all inputs of fme
   * - 1250 ps
     - ``start_i``, ``load_valid_i``, and the ranges and chroma weight in ``load_i``
     - ``pass_start``, ``accept`` (which follows ime's result valid), and the job
       table read at the result's slot

The outputs go to registers of fme and must be valid 1480 ps after the edge, except
``ready_o``. It is ANDed into ``pass_start``, so it must be valid by 800 ps, as
select's start ready is. Inputs hold for 30 ps after the edge, and outputs must not
change earlier than 30 ps after it.

.. list-table::
   :header-rows: 1

   * - wme_fme_chroma
     - Figure
   * - Cells
     - 656,580
   * - Registers
     - 85,575 (fetch 35,319, horizontal stage 37,398, wide lane 9,691, narrow lane
       2,748, the rest 419)
   * - Area (um2)
     - 91,906
   * - Slack at 2080 ps
     - 37 ps, the synthesis tool's layout estimate

The registers by instance come from ``syn/area_report.py`` on the netlist. The worst
path runs from a quadrant copy of the wide lane's selects through the plane
multiplexers into the halves of the vertical sums. The latest path from an input is
``load_valid_i``, which enables the fetch's copy of the search through two inverters
of some 180 loads each and has 216 ps to spare. ``start_i`` passes three gates into
the pass counter. We also synthesized the engine with a select copy per block row (8
copies) and per four pairs of a row (16), with every input at 600 ps: 98,891 um2
with 11 ps to spare and 99,845 um2 with 66 ps. The quadrant copies are kept as the smallest, but their margin is thin
for layout. The engine has not been laid out.

Verification
""""""""""""

``dv/unit/fme_chroma`` runs 64 searches in eight groups, one search every 64 cycles
within a group (two groups leave random idle cycles between some passes), with the
bilinear reset filter, unity-gain filters with negative taps, any taps with any shift,
and shift zero. The filter changes only between groups, while the engine is idle. A behavioural chroma copy serves the reads two
cycles later and returns unknown samples outside the block's chroma area, so a read of
any other sample fails the checks. The bests are often at the edges of the range, and
the half bests and final vectors fed back are random. The testbench computes every
term, integer-best term and prediction from the filter's definition and checks each at
its count, that every search of a group finishes as many cycles after the one before
as it started (64 at full rate), the 21 reads a chroma search, and that both clip
limits were reached at both depths. ``unit_fme_chroma_r7`` starts the engine from a
random state, and there the unknown samples of the copy are not detected.
``unit_fme_chroma_flush_s3`` flushes two groups during a pass or a fetch and requires
that no output of theirs comes afterwards and that the following group runs normally.

wme_bip
~~~~~~~

bip holds the list-0 prediction of a block until its list-1 search arrives, averages
the two, adds the two vector costs, and packs every search's record. sched marks a
list-0 search with ``bi_hold`` when the list-1 search of the same picture and
reference index is present, and that list-1 search with ``bi_pair``. Both lie in one
pass and follow each other in the walk, so one held prediction is enough, also with
two index pairs in one block such as (0, 0), (1, 0), (0, 1) and (1, 1). A list-1
search without its list-0 partner has ``bi_pair`` clear and gets a zero bi cost. Each
record goes to the record field address that its search carries, with the search's
reference index and pass, so bip reads only lambda and the fractional flag from the
job table.

The vector costs are computed per result, with no table to load. Stage 1 looks up the
two vector-cost entries of each vector and adds them, and stage 2 multiplies the sum
by the lambda of the result's own job, adds 8 and shifts right by four. The products
are exact, so this equals ``(LT[dx] + LT[dy] + 8) >> 4`` of the specification, and
the first result of a job is accepted like any other.

wme_wdma
~~~~~~~~

wdma queues records and completion entries, writes them on one AXI ID, counts write
responses per job, keeps the written-row watermark of each job slot, and sums the
costs reported in the completion entry.

The sums of index 0 stay per slot for the completion. The sums of table searches go
into a set for the pass being written (twelve cost sums and six bi sums). When a pass's
last block record enters the address stage, its set moves to a held set and the queue
stops until the pass's sum writes have left, one single-beat write per table search of
the pass, so they follow that pass's records and come before the next pass's. With a
third set free for the next pass, bip waits two cycles at the end of each pass that
has table searches, and longer only when a pass ends while the previous pass's sums
are still held. Jobs without further references never wait. A job is done at the
response of its last write, a sum write included, and an error response on a sum
write marks the job with write error.

Partition aggregation (wme_agg)
-------------------------------

``wme_agg`` turns the 16x16 SADs that ime computes over each refinement region into
the nine area partitions of every 64x64 area and writes one area record per area and
search to wdma. Its input is a stream of SAD beats, four candidates of one block a
cycle, and it never pushes back on that stream. Only one block streams at a
time, so one set of close logic serves every search. Per search the unit keeps a few
registers, and everything else lives in RAM.

The state of a search is kept by its member, its place in the pass, which is below
four in a pass of an aggregating job. A job with further references walks its
searches in passes of up to four, and every pass walks the stripes from the top, so
each member's maps, carried entries and sums are written before they are read and a
second pass finds them free without any clearing. For example, a B picture with four
references per list has two passes, (0, 0), (1, 0), (0, 1), (1, 1) and then (0, 2),
(1, 2), (0, 3), (1, 3), and (0, 2) uses the state that (0, 0) used. Every beat carries
its search's record field address, which the record close takes at stage 18, and the
job's last search sets ``last`` on the job's last area record.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``sad_valid_i``, ``sad_i``
     - in
     - Beats of the region passes from ime, no ready
   * - ``ready_o``
     - out
     - Registered. ime starts a search only while it is high
   * - ``area_valid_o``, ``area_ready_i``, ``area_o``
     - out, in, out
     - Area records to wdma, ``area_o`` and the valid straight from registers
   * - ``job_table_i``, ``job_aggregate_i``
     - in
     - Picture size and lambda by slot. Beats of a slot whose aggregate bit is clear
       are dropped at the input
   * - ``engine_cfg_i``
     - in
     - The vector-cost table
   * - ``abort_i``, ``idle_o``
     - in, out
     - Abort drops everything. Idle is high once nothing is in flight (see
       `Abort and idle`_)

Blocks and areas
~~~~~~~~~~~~~~~~

Everything about a beat's block follows from (bx, by) and the job's ``bw`` and ``bh``.
The block lies in area (bx >> 2, by >> 2), in the top stripe of the area when
``by[1]`` is 0 and in the left quadrant when ``bx[1]`` is 0. Within its quadrant the
block is number ``{bx[0], by[0]}``, so the walk order brings the blocks of a quadrant
as numbers 0, 1, 2 and 3. A quadrant is complete when all four of its blocks exist,
and only complete quadrants touch the maps. The stripe of an area closes at its last
walked block, the one with ``bx[1:0] == 3`` or ``bx == bw - 1`` and with ``by[0] == 1``
or ``by == bh - 1``. A top stripe's close writes the carried entry of the area. A
bottom stripe's close writes the record, and so does a top stripe's close when
``4r + 2 >= bh`` and the area has no bottom stripe. Areas cut by the right or bottom
edge are written the same way, with the partitions whose blocks are missing invalid.

Quadrant maps
~~~~~~~~~~~~~

Each member has two maps, one for left and one for right quadrants. A map covers the
region of the quadrant's block 0, ``w = 2 rx + 1`` columns by ``2 ry + 1`` rows, and is
split into four banks by column: vector column c of row y is in bank ``c mod 4`` at
word ``y * ceil(w / 4) + c / 4``. The largest region within the 1,225-candidate limit
needs 343 words per bank (25 by 49 vectors, 7 words a row for 49 rows). Lane l of a
beat sits at column ``vector.x + l - origin.x``, so the four lanes always fall in four
different banks and the bank of lane 0 rotates with the block's offset from the
quadrant's first block.

Block 0 writes its SADs. Blocks 1, 2 and 3 add theirs to the map where the vector lies
in the intersection of the regions of the quadrant's blocks so far, so block 3 ends
with the 32x32 SAD in the map and in its lane. We keep the intersection rectangle,
the map origin and the cost predictor of block 0 per member and map. The first beat
of a block narrows the rectangle and later beats read it, so no entry outside the
intersection is ever read. Block 3 writes its sum back because the right quadrant
needs the left quadrant's final SADs. While the right quadrant's block 3 streams, the
left map is read at the same vectors wherever they lie in both final intersections,
which gives the 64x32 SAD ``TL(v) + TR(v)`` in the top stripe and ``BL(v) + BR(v)``
in the bottom stripe. The left map of the next area is written only by beats that
come later in the stream, and every write lands after every earlier read, so these
reads always see the finished left quadrant.

RAM packing and forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~

The four members of a map bank share one RAM word, 4 x 20 bits, so there are eight
RAMs of 343 x 80 bits. ``wme_ram_1r1w`` maps each to six 128 x 64 register files, 48 in
all, against 96 with one RAM per member, map and bank. We do not use a write mask.
Every access reads the whole word, changes its own member's entry and writes the
whole word back three cycles after the read. A masked write would leave the other
three entries to the RAM, but a read of another member in the cycle of that write
returns an undefined word, and its entry cannot be recovered. With whole-word writes
the word in flight is always the latest one, so forwarding it covers that case too.

An access is read from the RAM at stage 5. The data returns at stage 6 and is
registered there, the entry is added to at stage 7 and the word is written at stage
8. The register keeps the register file's output delay and the add in separate
cycles. When the RAM data returns, the three accesses ahead of it still have their
writes in flight:

.. list-table::
   :header-rows: 1

   * - Access ahead
     - Its word, when the RAM data returns
     - Forwarded
   * - Three
     - Written in the read cycle, so the RAM returned it undefined. Held one more
       cycle as the late word
     - Into the read register
   * - Two
     - In the write register
     - Into the read register
   * - One
     - Being summed, in the write register a cycle later
     - At the add

Each address compare is made a cycle before its select and registered, so the data
stages only select. The read stage also picks the access's own entry out of the word
(zero for block 0, which writes without adding), so the add starts from a register
and the member select of the word runs beside it. Where the access one ahead summed
the same entry of the same word, its sum is taken from the value register that feeds
the closes. The case this serves is a single-reference job whose refinements follow
each other directly: block (x, y + 1) streams vector v one to three cycles after
block (x, y) did, and reads the sum that block (x, y) has not yet written. A
simulation check in ``wme_agg_bank`` compares every forwarded entry with a model of
the entries in access order.

The RAM enables are the valids of the read and write stages, which are reset. The
write address register is not, so after reset it can hold an address past the end of
the map, but only while the write valid is low.

Closes
~~~~~~

The lanes of a quadrant's block 3 give the 32x32 key of each vector, cost and then
magnitude, y and x as in ``wme_pkg::make_key`` with a 23-bit cost. Two compare stages
reduce the four lanes and a third keeps the running minimum. The vector cost
``(lambda * (COST_TABLE[dx] + COST_TABLE[dy]) + 8) >> 4`` is formed in five stages per
lane, against the quadrant's own predictor and against the left quadrant's, from the
table in ``engine_cfg_i`` and the lambda of the beat's slot. The products are exact,
so it equals the specification's sum of two lambda table entries.

During the right quadrant's block 3 each lane also keeps its four least 64x32 keys
in a sorted list, which takes one compare per entry and a shift in one cycle. After
the block's last beat the four lane lists are merged in six stages into the best
four in key order. In the top stripe that is the carried list L, and its head is the
64x32 top result. In the bottom stripe the head is the 64x32 bottom result.

The top stripe of area (a, r) leaves a carried entry for its bottom stripe in a RAM
of 4 members x 64 area columns (``Cfg.MaxWidth`` / 64) of 499 bits, 16 register
files. A carried cost keeps only the bits it can reach, 22 for a 64x32 cost and 21
for a 32x32 one, so the entry still fits eight macro columns, where the full 23-bit
costs would take nine:

.. list-table::
   :header-rows: 1

   * - Field
     - Contents
   * - ``count``
     - Vectors in L, ``min(4, |C(1)|)``, zero when the 64x32 top is invalid
   * - ``list[k].vector``
     - Vector k of L, quarter pel
   * - ``list[k].cost``
     - Its 64x32 top cost, ``TL + TR + mvcost(P(4a, 4r))``
   * - ``list[k].left_cost``
     - ``TL + mvcost(P(4a, 4r))``, the 32x64 left cost less BL
   * - ``list[k].right_cost``
     - ``TR + mvcost(P(4a + 2, 4r))``, the 32x64 right cost less BR
   * - ``top_left``, ``top_right``
     - The 32x32 top-left and top-right results: vector, cost and valid

The bottom stripe reads the entry with the first beat of each bottom quadrant's
block 3 and of its close. As those quadrants close, each lane is compared with the
carried vectors. The bottom-left close adds BL(k) to the 64x32 top cost and to the
left base and keeps the two sums per member until the bottom-right close. That close
adds BR(k) to the first sum and to the right base, which gives the 64x64 cost of the
vectors in both bottom intersections, the 32x64 left cost of those in the left one
and the 32x64 right cost of those in the right one. Two compare stages pick each
partition's least key among at most four vectors, so no RAM is searched after a
stream.

Stages
~~~~~~

Stage 0 is the input register, and the beat moves one stage a cycle. The record of a
block's last beat is queued at stage 22, 23 cycles after the beat arrived.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Place of the block in its area, close flags
   * - 1
     - Region corners, lane vectors, map words per row
   * - 2
     - Quadrant state of the member: intersection, origin, predictor
   * - 3
     - Lanes inside the intersections, offsets into both maps
   * - 4 and 5
     - Row start and lane words, rotated into bank accesses at the RAM address
       register, vector costs start
   * - 6 to 8
     - RAM data registered with the older forwards, add with the newest, write back
   * - 9 and 10
     - Map values in lane order, 64x32 SADs, costs and keys, lane lists
   * - 11 to 14
     - Lane reduction, running 32x32 minimum, its result
   * - 11 to 17
     - Merge of the lane lists
   * - 17
     - Left results per member, carried entry written by a top close or read by a
       bottom block
   * - 18 to 20
     - Carried vectors compared with the lanes, bottom sums, per-member bottom-left sums
   * - 21 and 22
     - Least 64x64 and 32x64 keys, address and record

The left results per member and the carried RAM are written and read at stage 17, in
stream order, and a bottom stripe's first read of its entry comes at least one beat
after the top close that wrote it. The bottom-left sums are written at stage 20 and
read from stage 19 on, which is safe because the bottom-right close follows the
bottom-left close by at least three blocks. So nothing is read before it is written.

Queue and ready
~~~~~~~~~~~~~~~

Records leave in close order through two queues and an output register, which keeps
``area_o`` and its valid straight from flops. Every record takes an entry of the order
queue. A wide record, one whose area has a 64x32 top or a 32x64 left, also takes an
entry of the data queue with its other eight partitions. A record that is not wide can
hold the 32x32 top left at most, because every other partition needs one of those two
blocks ((4a + 3, 4r + 1) or (4a + 1, 4r + 3)) to exist.

.. list-table::
   :header-rows: 1

   * - Queue
     - Entries
     - Entry
     - Contents
   * - Order
     - ``Cfg.AreaQueueDepth`` + 4 (12)
     - 88 bits
     - Slot, line address, last and wide flags, the 32x32 top-left partition
   * - Data
     - ``Cfg.AreaQueueDepth`` (8)
     - 416 bits
     - The eight other partitions of a wide record

The two FIFOs share one output register of 504 bits, which takes the head of the order
FIFO and, for a wide record, that of the data FIFO. The order FIFO has one entry fewer
than its queue, because every record passes through the output register. The data
FIFO has all eight, because a record that is not wide leaves the register's data part
unused while wide records wait behind it. The entries leave out what is always zero
in an area record: the byte offset and top bits of the address, the two fraction bits
of every integer vector and record bits 511:504. The output register's data is
expanded back to the full record by wiring alone, and an assertion checks that every
record survives the round trip, which also checks that a record that is not wide has
nothing outside its top-left partition. The data FIFO is 3,328 bits, the order FIFO
968 bits and the output register 504 bits. Each is within the 4,096 bits that we allow
in flops for one array, and together they are 4,800 bits against the 4,024 of the
single queue of eight 503-bit entries that they replace.

The stream has no ready, so a record must find a place whenever it reaches the
queue. A block that will write a record reserves a place in the order queue with its
first beat, and a wide record one in the data queue as well. A reservation becomes an
entry when the record is queued. ime may hold three started searches whose passes
have not begun, and one more closing first beat can arrive before ``ready_o`` falls,
so ``ready_o`` is high only while both queues keep four places free:

.. code-block:: text

   ready = queued + reserved + arriving + 3 + 1 <= AreaQueueDepth + 4
       and queued_wide + reserved_wide + arriving_wide + 3 + 1 <= AreaQueueDepth

``ready_o`` is a register. Only the first beat of a block that closes an area counts
as arriving, so passes that close nothing never lower it. The decode of the first
stage tells a closing block from the others and a wide record from a narrow one, and
the wide flag travels with the tag to the queue.

A record close holds its place from its first beat until wdma takes the record. The
record reaches the queue 23 cycles after the block's last beat and, with
``area_ready_i`` high, is taken from the output register 25 cycles after it. The four
searches of an area's last walked block follow each other in the stream, and each
writes a record. Release 1.1 had six entries, which let only two closes be in flight
while ``ready_o`` stayed high, so ``ready_o`` fell for passes of 23 beats or fewer.
The unit testbench measures this in a four-search job of 128 by 64 pixels with
pairing, in which a pass of L beats starts every L + P cycles for P predictor reads:

.. list-table::
   :header-rows: 1

   * - Depth, ready rule
     - L = 1, P = 1
     - L = 3, P = 1
     - L >= 12, P = 1
     - any L, P = 8
   * - 6, every first beat
     - ready low 25 cycles, array held 20
     - low 30, held 14
     - low up to 41, held 0
     - low up to 22, held 0
   * - 6, closing first beats
     - low 25, held 20
     - low 29, held 14
     - low up to 40, held 0
     - low up to 21, held 0
   * - 8, closing first beats
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0

The counts are cycles over the job's 128 passes. With eight entries ``ready_o`` stays
high through all four closes of an area, even in passes of one beat, and the test
``unit_agg_q6_s3`` keeps a data queue of six running (an order queue of ten).

Eight closes in flight need twelve places, and at one pass every two cycles they come
in two cases. Where bw % 4 == 1 the last area has one block column, so its four closes
follow those of the area before within four passes. In the last stripe of an odd bh,
which has one block row, the last area's closes follow those of the area before two
or three columns later when bw % 4 is 2 or 3. In both cases the later four records
are not wide (a one-column area has no partition at all), so the data queue holds
four records and its four places of margin, and the order queue the eight records and
its margin. The single queue of eight entries let ``ready_o`` fall
there. The unit testbench runs two jobs of each shape back to back at the smallest
regions (one beat a pass, P = 1, four searches with pairing), 128 to 176 pixels wide
and 64 to 112 high, and counts the cycles of ``ready_o`` low (``unit_agg_s1``):

.. list-table::
   :header-rows: 1

   * - bw (bw % 4)
     - bh 4
     - bh 5
     - bh 6
     - bh 7
   * - 8 (0)
     - 0
     - 0
     - 0
     - 0
   * - 9 (1)
     - 26
     - 68
     - 52
     - 68
   * - 10 (2)
     - 0
     - 26
     - 0
     - 26
   * - 11 (3)
     - 0
     - 7
     - 0
     - 7

These are the counts of the single queue of eight. With the order and data queues
every count is zero, and so is every count of held passes, which the test requires.
Two faster streams are not covered. Passes of one beat with no predictor enabled have
no predictor read between them, and at one pass a cycle the closes of two full areas,
16 passes apart where bw % 4 == 2, are in flight together with eight wide records, so
``ready_o`` falls. A run of jobs of one or two blocks each can also bring closes
faster than one walk does. Assertions check that no record ever finds either queue full and that every
record close had its places reserved.

Abort and idle
~~~~~~~~~~~~~~

While ``abort_i`` is high every stage, bank access, reservation and queued record is
dropped and ``ready_o`` is low. ime's beat output is a register, so a beat can still
arrive in the first cycle of an abort. Like every beat during the abort it is
dropped before stage 0 and leaves no state, so the unit is idle after one cycle of
abort. The output register drops its record in the first cycle of the abort, in
which wdma takes none. Map contents, intersections and carried entries need no
clearing, because the first block of every quadrant and the top stripe of every area
write them before they are read.

``idle_o`` is high when no beat is in the pipeline, no record close is in progress
and the record queue is empty. A record close is in progress from its block's first
beat until its record is queued. Areas that wait for the beats of a later stripe
hold state in the carried RAM and in per-search registers, but they are not work in
progress, because nothing more happens to them without new beats and an abort
discards them. So ``idle_o`` can be high between the stripes of a job.

Synthesis of ``wme_agg`` alone (the script of ``make synth`` with ``wme_agg`` as the
top and the constraints of ``syn/layout/wme_unit.sdc``, 2080 ps at the slow corner)
gives 83,561 cells, of which 24,613 are registers, an area of 30,892 square microns
and 64 register-file macros: 48 for the maps and 16 for the carried entries (``make
pnr UNIT=wme_agg`` and ``make unit-area``). The order and data FIFOs take 980 and
3,274 of the registers.

The figures of the next paragraph were measured before the queue was split, on RTL
with the single queue of eight entries. Between registers the layout estimate met
2080 ps with at least 28 ps to spare,
because synthesis spends the rest of the period on area. With the period cut to
1980 ps in a copy of the constraints, the worst register-to-register path still had
45 ps of slack, so these paths had about 145 ps in hand. The longest were the capture
sums of the bottom stripe and the lane lists. The bank add, which starts from
registers, was not among them.

The estimate misses the clock by 34 ps on one path, from the ``ready_o`` register to
its port (40 ps with the single queue). ``ready_o`` has the 400 ps budget of a direct output, and synthesis takes
an estimated clock tree of about 230 ps on top of it, which leaves about 105 ps for a
register and its output inverter that take about 135 ps. In layout the port delays
count from the clock at one of the unit's own registers, and the routed unit meets
2080 ps at both corners with 149.8 ps of setup slack at the slow corner
(``make pnr``, ``syn/layout/README.rst``).
