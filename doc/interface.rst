Watzmann-ME interface specification
===================================

Watzmann-ME searches the pictures of an adaptive-bitrate ladder for motion. Software
writes picture jobs into a descriptor ring in memory and rings a doorbell. The block
fetches each job, searches every 16x16 block of its current picture (or pair of
pictures) against each reference, writes one 64-byte record per block and reference,
and then writes one completion entry per job into a completion ring. A job can
also ask for the large partitions (32x32 up to 64x64), which are aggregated from
the 16x16 SADs and written as area records after the block records of each search.
Each list of a current picture names up to four references, the first in the
descriptor and the others in a search table.
Pictures are 8-bit luma, or 10-bit luma in two planes where a job asks for it. A job
can also add the pictures' chroma to the cost of its fractional refinement. This document
defines everything that can be observed at the ports: the registers, the memory
formats, the exact motion search result, the order of memory traffic where it matters,
and the behaviour under errors, abort and reset. The reference model and the tests
are written from this document alone.

Ports
-----

The block has one clock and one active-low asynchronous reset. Both bus ports run on
the core clock.

=============  =========  ==========================================================
Port           Direction  Description
=============  =========  ==========================================================
``clk_i``      in         Core clock, 480 MHz nominal
``rst_ni``     in         Asynchronous reset, active low, released synchronously
``reg_req_i``  in         AXI4-Lite slave request, 12-bit address, 32-bit data
``reg_rsp_o``  out        AXI4-Lite slave response
``mem_req_o``  out        AXI4 master request, 40-bit address, 128-bit data
``mem_rsp_i``  in         AXI4 master response
``irq_o``      out        Level interrupt, high while any enabled interrupt is pending
=============  =========  ==========================================================

The bus ports are packed structs (``lite_req_t``, ``lite_rsp_t``, ``axi_req_t`` and
``axi_rsp_t`` of ``wme_pkg``) passed to ``wme_top`` as type parameters. Their fields
carry the AXI signal of the same name (``ar_valid`` is ARVALID, ``r.data`` is RDATA).

AXI4 master
~~~~~~~~~~~

Every read is one 64-byte burst (ARLEN 3, ARSIZE 4, ARBURST INCR) at a 64-byte
aligned address. Up to ``Cfg.ReadBursts`` reads are outstanding, each with its own
ARID from 0 to ``Cfg.ReadBursts - 1``. An ARID is reused only after the last beat
of its burst has been accepted. Read data may return in any ID order and interleaved
beat by beat. RREADY is high from the first clock edge after ``rst_ni`` rises.

The requirement names 32 outstanding bursts. At 300 cycles of memory latency, 32
bursts deliver at most 6.8 bytes per cycle, while the top rungs of the target
workload need about 9.4 bytes per cycle for a 64-cycle search. The default is
therefore 64 outstanding bursts (13.6 bytes per cycle) and a 6-bit ARID. With
``Cfg.ReadBursts`` set to 32 and a 5-bit ID the block works unchanged, but the top
rungs become port bound and a search takes longer than the 64 cycles of the array.

Writes use AWID 0, so their responses return in order. A record is one 64-byte burst
(AWLEN 3), a completion entry one 32-byte burst (AWLEN 1) and a sum write into a
search table one 16-byte burst (AWLEN 0), all with AWSIZE 4 and INCR. Write data
never precedes the handshake of its write address. WSTRB is all ones, except for
sum writes, which carry ``0x0FF0`` (see Table sums), and writes dropped by an abort
(see Abort), which are sent with WSTRB zero. Every VALID on the master, once
asserted, stays asserted with its payload unchanged until its handshake. AxCACHE,
AxPROT, AxQOS and AxLOCK are zero.

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave accepts one write (address and data together) and one read at a time; a
read and a write can be accepted in the same cycle and are independent. A read in
the cycle of a write to the same register returns the value before the write. WSTRB
selects the bytes that are written. Unmapped offsets respond OKAY, read as zero and
ignore writes. Reserved bits read as zero.

Memory formats
--------------

Pictures
~~~~~~~~

An 8-bit picture is luma stored in tiles of 16 columns by 4 rows, 64 bytes each,
row-major inside the tile. Pixel (x, y) of a picture at base ``B`` with tile-row
stride ``S`` (in 64-byte units) lies at::

  B + (y / 4) * S * 64 + (x / 16) * 64 + (y % 4) * 16 + (x % 16)

Width ``W`` is 16 to 4096 and height ``H`` 16 to 2304. ``S`` must be at least
``ceil(W / 16)``. Tile pixels past the right or bottom edge are never used.

A job with ``depth10`` set reads every picture it names (both current pictures and
every reference) as 10-bit luma in two planes. The MSB plane holds bits 9:2 of each
sample at ``B`` in exactly the tile format above. The LSB plane starts at
``L = B + S * ceil(H / 4)`` (64-byte units) and holds bits 1:0 in tiles of 16 columns
by 16 rows, 64 bytes each, with the same stride ``S``. The low bits of sample (x, y)
are bits ``2 (x % 4) + 1 : 2 (x % 4)`` of the byte at::

  L * 64 + (y / 16) * S * 64 + (x / 16) * 64 + ((y % 16) / 4) * 16 + (y % 4) * 4 + (x % 16) / 4

So the 16-byte quarter q of LSB tile (tx, ty) holds the low bits of MSB tile
(tx, 4 ty + q), and one 128-bit beat of an LSB burst covers one MSB tile. The sample
is ``4 * msb + lsb``. Software must give a 10-bit picture ``S * (ceil(H / 4) +
ceil(H / 16))`` units of memory. For example, with ``W = H = 64`` and ``S = 4`` the LSB
plane starts 64 units after ``B``, and the low bits of sample (21, 37) are bits 3:2
of byte ``(B + 64) * 64 + 2 * 256 + 64 + 16 + 4 + 1``. An 8-bit job's sample is the
byte of its single plane. A picture searched with the chroma term also holds a chroma
plane behind these planes (see Chroma planes).

Record fields
~~~~~~~~~~~~~

Each search (one current picture against one reference) writes a record field:
``ceil(W/16) * ceil(H/16)`` records of 64 bytes in block raster order, so the record
of block (bx, by) lies at ``base + (by * ceil(W/16) + bx) * 64``.

Bit ``i`` of a record is bit ``i % 8`` of byte ``i / 8``.

==============================  ==================================================
Bits                            Field
==============================  ==================================================
``32p+15 : 32p``                Vector x of partition p, quarter pel, signed
``32p+31 : 32p+16``             Vector y of partition p, quarter pel, signed
``288+20p+19 : 288+20p``        Cost of partition p
``487 : 468``                   Bi-prediction cost
``488``                         Bi-prediction cost valid
``489``                         Fractional search was on
``490``                         Chroma term was on
``511 : 491``                   Zero
==============================  ==================================================

Partitions are numbered p = 0 to 8: 16x16; 16x8 top and bottom; 8x16 left and
right; 8x8 top-left, top-right, bottom-left and bottom-right.

Area fields
~~~~~~~~~~~

A search of a job with ``aggregate`` set also writes an area field of ``aw * ah``
records of 64 bytes, with ``aw = ceil(bw/4)`` and ``ah = ceil(bh/4)`` (``bw`` and
``bh`` are the blocks per row and the block rows of the record field). It follows
the search's block records directly, so area (a, r) lies at
``base + (bw * bh + r * aw + a) * 64``, where ``base`` is the search's record field.
Software must reserve ``bw * bh + aw * ah`` records for such a search.

==============================  ==================================================
Bits                            Field
==============================  ==================================================
``32p+15 : 32p``                Vector x of area partition p, quarter pel, signed
``32p+31 : 32p+16``             Vector y of area partition p, quarter pel, signed
``288+21p+20 : 288+21p``        Cost of area partition p, bits 20:0
``477+p``                       Area partition p valid
``486+2p+1 : 486+2p``           Cost of area partition p, bits 22:21
``511 : 504``                   Zero
==============================  ==================================================

Area partitions are numbered p = 0 to 8: 64x64; 64x32 top and bottom; 32x64 left
and right; 32x32 top-left, top-right, bottom-left and bottom-right. Their vectors
are integer vectors times four. The two cost fields hold the exact cost, which needs
at most 23 bits (a 10-bit 64x64 SAD of at most 4096 * 1023 plus a vector cost below
2^17). An 8-bit cost stays below 2^21, so bits 22:21 are zero for every 8-bit job
and its area records are those of release 1.1. An invalid partition has vector,
cost and valid bit zero.

Descriptor
~~~~~~~~~~

A descriptor is 128 bytes, 32 little-endian words. Addresses of pictures and fields
are given in 64-byte units (the byte address shifted right by six). The descriptor
holds up to four searches, numbered s = 0 to 3: picture A list 0, picture A list 1,
picture B list 0 and picture B list 1. Search s is present when ``s % 2 < refs_a``
(s < 2) or ``pair`` is set and ``s % 2 < refs_b`` (s >= 2). Per-search fields of
absent searches are ignored. Words 29 and 30 add up to three further references to
the list of each present search (see More references per list).

=======  ========  ======================  ============================================
Word     Bits      Field                   Meaning
=======  ========  ======================  ============================================
0        1:0       ``layer``               Rung, 0 is the smallest
0        2         ``pair``                Two current pictures A and B
0        3         ``level_cplus``         Two-block-row stripes (Level C+)
0        4         ``pairing``             Shared windows for equal references
0        5         ``merged``              Merged windows, range x up to 96
0        6         ``frac_enable``         Half- and quarter-pel refinement
0        7         ``aggregate``           Area records of the large partitions
0        15:8      ``pred_enable``         Predictor enables, bit i is predictor i
0        17:16     ``refs_a``              References of picture A, 1 or 2
0        19:18     ``refs_b``              References of picture B, 1 or 2, 0 without pair
0        22:20     ``gop_log2``            GOP size is 2^gop_log2, at most 16
0        23        ``depth10``             10-bit pictures in two planes
0        27:24     ``gop_level``           Level in the GOP, at most gop_log2
1        12:0      ``width``               Width in pixels
1        27:16     ``height``              Height in pixels
2        6:0       ``range_x``             Window range x (Rx)
2        12:8      ``range_y``             Window range y (Ry)
2        22:16     ``refine_x``            Refinement range x (rx)
2        28:24     ``refine_y``            Refinement range y (ry)
3        11:0      ``lambda``              Lambda, unsigned with four fraction bits
3        31:16     ``stride``              Tile-row stride of all pictures, 64-byte units
4        11:0      ``mv_scale_x``          Spatial vector scale x, unsigned 4.8
4        27:16     ``mv_scale_y``          Spatial vector scale y, unsigned 4.8
5        15:0      ``pos_scale_x``         Spatial position scale x, unsigned 0.16
5        31:16     ``pos_scale_y``         Spatial position scale y, unsigned 0.16
6        8:0       ``src_blocks_x``        Blocks per row of the spatial source field
6        23:16     ``src_blocks_y``        Block rows of the spatial source field
6        31:24     ``group``               Picture group tag
7        8s+7:8s   ``spatial_prod[s]``     Producer offset of the spatial source
8        8s+7:8s   ``temporal_prod[s]``    Producer offset of the temporal source
9        8s+5:8s   ``dist_cur[s]``         Distance current to reference, signed
10       8s+5:8s   ``dist_src[s]``         Distance of the temporal source, signed
11       31:0      ``cur_a``               Picture A
12       31:0      ``cur_b``               Picture B
13+s     31:0      ``ref[s]``              Reference of search s
17+s     31:0      ``record[s]``           Record field of search s
21+s     31:0      ``spatial[s]``          Spatial source field of search s
25+s     31:0      ``temporal[s]``         Temporal source field of search s
29       31:0      ``table``               Search table of the further references
30       2s+1:2s   ``more_refs[s]``        Further references of the list of search s,
                                           0 to 3
30       13:8      ``chroma_weight``       Chroma weight wc, 0 to 63 (see Chroma term
                                           in the cost)
31       31:0      ``cookie``              Returned in the completion entry
=======  ========  ======================  ============================================

Unlisted bits are reserved; software must write them as zero and the block ignores
them. The block reads ``table`` only when a ``more_refs`` field is above zero. A
producer offset is a signed byte: -15 to -1 names an earlier ring entry, 1 to 3 a
later one, and ``0x80`` means the source field was complete before submission.

Search table
~~~~~~~~~~~~

We name a search (s, i): reference index i in the list of descriptor search s.
Index 0 is search s of the descriptor, and indices 1 to ``more_refs[s]`` sit in the
search table at ``table``, one 32-byte entry of eight little-endian words each.
Search (s, i) is present when search s is present and i is at most ``more_refs[s]``.
Entries are ordered by index i from 1 to 3 and, within one index, by s from 0 to 3,
so picture A comes before B and list 0 before list 1. Absent searches take no entry.
A job therefore has ``E = more_refs[0] + more_refs[1] + more_refs[2] + more_refs[3]``
entries, at most 12, and entry e lies at byte ``64 * table + 32 * e``. For example, a
single picture with ``more_refs`` 3, 1, 0, 0 (word 30 is ``0x07``) has four entries,
(0, 1), (1, 1), (0, 2) and (0, 3) in that order.

====  ======  =================  ====================================================
Word  Bits    Field              Meaning
====  ======  =================  ====================================================
0     31:0    ``ref``            Reference
1     31:0    ``record``         Record field
2     31:0    ``spatial``        Spatial source field
3     31:0    ``temporal``       Temporal source field
4     7:0     ``spatial_prod``   Producer offset of the spatial source
4     15:8    ``temporal_prod``  Producer offset of the temporal source
4     21:16   ``dist_cur``       Distance current to reference, signed
4     29:24   ``dist_src``       Distance of the temporal source, signed
5     31:0    ``cost_sum``       Written by the block, sum of the 16x16 cost of every
                                 block record of the search
6     31:0    ``bi_sum``         Written by the block, sum of the bi-prediction cost
                                 of every block record of the search
7     31:0                       Reserved, never written
====  ======  =================  ====================================================

Words 0 to 4 have the meaning and encoding of the descriptor fields of the same
names for search s. Every job-wide field of the descriptor (modes, ranges, lambda,
predictor enables, scales, stride, depth and chroma weight) applies to the table
searches as well.
The block reads words 0 to 4 of each entry and ignores the rest of what it reads.
Unlisted bits of word 4 are reserved like those of the descriptor.
It writes words 5 and 6 of every entry of a valid job (see Table sums) and nothing
else of the table.

The table is read as ``ceil(E / 2)`` bursts of 64 bytes, so software must make
``64 * ceil(E / 2)`` bytes readable at ``table``. With E odd, the second half of the
last burst is read and ignored.

Completion entry
~~~~~~~~~~~~~~~~

A completion entry is 32 bytes, eight little-endian words.

====  ======  ===============  ====================================================
Word  Bits    Field            Meaning
====  ======  ===============  ====================================================
0     15:0    ``index``        Ring index of the job's descriptor
0     23:16   ``status``       Status bits, below
0     31:24   ``reason``       Validation reason code, zero for a valid job
1     31:0    ``cookie``       Copied from the descriptor
2+s   31:0    ``cost_sum[s]``  Sum of the 16x16 cost of every block record of
                               search s
6     31:0    ``bi_sum_a``     Sum of the bi-prediction cost of picture A
7     31:0    ``bi_sum_b``     Sum of the bi-prediction cost of picture B
====  ======  ===============  ====================================================

Sums saturate at 2^32 - 1 and are zero for absent searches and invalid jobs. They
are the sums of the descriptor's searches, index 0 of each list. The sums of table
searches go to their table entries.

======  ====================  ======================================================
Bit     Status                Meaning
======  ====================  ======================================================
0       valid                 Always one
1       invalid               The descriptor failed validation, no records written
2       read error            SLVERR or DECERR on a picture or source read
3       write error           SLVERR or DECERR on a block or area record write or a
                              sum write
4       source failed         A producer of this job is invalid or has a read or
                              write error
======  ====================  ======================================================

Block and area records of a job with a read or write error are undefined; the cost
sums are still reported and written to the table as computed. Area records never
add to the sums.

Registers
---------

All registers are 32 bits. Offsets are bytes from the slave base.

======  =====================  ======  ===========  ============================================
Offset  Name                   Access  Reset        Fields
======  =====================  ======  ===========  ============================================
0x000   ``ID``                 RO      0x574D0103   Block tag and version 1.3
0x004   ``CTRL``               RW      0            0 ENABLE, 1 ABORT (W1S), 2 INIT (W1),
                                                    3 CLEAR_COUNTERS (W1)
0x008   ``STATUS``             RO      0            0 BUSY, 1 HALTED, 2 ABORTING,
                                                    3 COMPLETION_FULL
0x00C   ``IRQ_STATUS``         W1C     0            0 COMPLETION, 1 JOB_ERROR, 2 ABORT_DONE,
                                                    3 FAULT
0x010   ``IRQ_ENABLE``         RW      0            Enables of the IRQ_STATUS bits
0x014   ``FAULT_STATUS``       RO      0            0 descriptor or table read,
                                                    1 completion write,
                                                    3:2 response code
0x018   ``FAULT_ADDR_LO``      RO      0            Address of the faulting burst, 31:0
0x01C   ``FAULT_ADDR_HI``      RO      0            Address bits 39:32
0x020   ``DESC_BASE_LO``       RW      0            Descriptor ring base 31:6
0x024   ``DESC_BASE_HI``       RW      0            Base bits 39:32
0x028   ``DESC_SIZE``          RW      0            Entries, 2 to 4096
0x02C   ``DESC_PROD``          RW      0            Next entry software will write (doorbell)
0x030   ``DESC_CONS``          RO      0            Oldest entry without a completion
0x040   ``CMPL_BASE_LO``       RW      0            Completion ring base 31:5
0x044   ``CMPL_BASE_HI``       RW      0            Base bits 39:32
0x048   ``CMPL_SIZE``          RW      0            Entries, 2 to 4096
0x04C   ``CMPL_PROD``          RO      0            Next entry the block will write
0x050   ``CMPL_CONS``          RW      0            Next entry software will read
0x060   ``FILTER_TAPS0``       RW      0x14FB0100   Taps 0 to 3, signed bytes
0x064   ``FILTER_TAPS1``       RW      0x0001FB14   Taps 4 to 7, signed bytes
0x068   ``FILTER_CTRL``        RW      0x65         3:0 shift s, 7:4 length N
0x080   ``RD_REF_LO/HI``       RO      0            Reference bytes read (0x084 high word)
0x088   ``RD_CUR_LO/HI``       RO      0            Current-picture bytes read
0x090   ``RD_PRED_LO/HI``      RO      0            Predictor source bytes read
0x098   ``RD_DESC_LO/HI``      RO      0            Descriptor and search table bytes read
0x0A0   ``WR_LO/HI``           RO      0            Bytes written with a non-zero strobe
0x0A8   ``BUSY_CYC_LO/HI``     RO      0            Cycles the SAD array evaluated a candidate
0x0B0   ``STRIPE_CYC_LO/HI``   RO      0            Cycles a stripe was active
0x0C0   ``CHROMA_TAPS[p]``     RW      Bilinear     Chroma taps of phase p, at 0x0C0 + 4p,
                                                    p = 0 to 7. Byte k is the signed tap
                                                    h[p][k - 1], k = 0 to 3
0x0E0   ``CHROMA_CTRL``        RW      0x3          2:0 chroma shift sc
0x100   ``COST_TABLE[i]``      RW      0            7:0 entry i of the vector-cost table,
                                                    at 0x100 + 4i, i = 0 to 63
======  =====================  ======  ===========  ============================================

Counters are 64 bits. Reading a low word captures the high word, and the next read of
the high word returns the captured value. Read bytes are counted as read beats
delivered to the units (16 bytes each, by the unit that asked for them), so beats
discarded during an abort are not counted. Written bytes are counted as W beats
accepted with a non-zero strobe, 16 bytes each, so a sum write adds 16. The array-busy
counter counts cycles in which the IME evaluated at least one candidate. The stripe
counter counts cycles from the issue of the first window fill of a stripe to the end
of the last IME search of that stripe, counting overlapping stripes once.

The reset value of the filter is the six-tap filter (0, 1, -5, 20, 20, -5, 1, 0) with
shift 5 and length 6. The chroma filter resets to the bilinear filter with shift 3
(see Chroma filter). The vector-cost table, both filters and lambda of a job must not
be changed while STATUS.BUSY is set; records of jobs in flight are undefined if they
are.
The ring registers must only be written while CTRL.ENABLE is clear and STATUS.BUSY is
clear, except DESC_PROD and CMPL_CONS, which may be written at any time.

Control bits
~~~~~~~~~~~~

ENABLE allows descriptor fetch. Clearing it stops fetch; jobs already fetched run to
completion. INIT, when STATUS.BUSY is clear, sets DESC_CONS and CMPL_PROD to zero,
clears HALTED and the fault registers, and forgets the group and layer of earlier
descriptors; it is ignored while busy. INIT and CLEAR_COUNTERS read as zero. CLEAR_COUNTERS sets
all counters to zero in the cycle of the CTRL write's handshake, and each counter then
holds exactly the events of the cycles after that one. A read beat counts in the cycle
of its R handshake and a written beat in the cycle of its W handshake, so a beat
accepted in the clear's cycle or before is not counted, whenever it reaches the
counter. Array-busy and stripe cycles count in the cycle in which they occur.
ABORT starts an abort (see
Abort); it reads as one until the abort is done.

BUSY is set while any descriptor is fetched but not completed, or any unit holds
work. COMPLETION_FULL is set while a completion entry waits for space in the
completion ring.

Interrupts
~~~~~~~~~~

COMPLETION is set when CMPL_PROD moves; JOB_ERROR when an entry with any of status
bits 1 to 4 is written; ABORT_DONE when an abort ends; FAULT when the block halts on
a fault. A W1C write and a set in the same cycle leave the bit set. ``irq_o`` is the
OR of IRQ_STATUS AND IRQ_ENABLE and follows the registers one cycle later.

Rings
-----

The descriptor ring holds DESC_SIZE entries of 128 bytes at DESC_BASE; entry i lies at
``DESC_BASE + 128 i``. Software writes entries from DESC_PROD on and then advances
DESC_PROD modulo DESC_SIZE. While ENABLE is set, the block fetches entries from its
fetch index up to DESC_PROD, keeping at most four fetched jobs that have no
completion. When ENABLE is set, fetch continues after the last entry fetched, which
is DESC_CONS once every fetched job has its completion entry, and after reset, INIT or
an abort. DESC_CONS moves
past an entry when its completion entry has been written. Software must not rewrite
entries from DESC_CONS up to DESC_PROD, nor their search tables.

The completion ring holds CMPL_SIZE entries of 32 bytes at CMPL_BASE. The block
writes entry CMPL_PROD and advances CMPL_PROD modulo CMPL_SIZE after the entry's write
response. The ring is full when ``(CMPL_PROD + 1) % CMPL_SIZE == CMPL_CONS``; the block
then waits with COMPLETION_FULL set until software advances CMPL_CONS, so at most
CMPL_SIZE - 1 entries are unread. Jobs behind the waiting entry still run, but no
descriptor is fetched beyond the four-job table.

Validation
----------

A fetched descriptor is checked before it may start. The first failing rule, in the
order of the table, gives the reason code. A job that fails completes in ring order
with status valid and invalid, its reason, zero sums, and writes no records. The
engine goes on with the next job.

======  ============  ======================================================================
Code    Reason        Rule that fails
======  ============  ======================================================================
1       size          width outside 16 to 4096 or height outside 16 to 2304
2       stride        stride below ceil(width / 16)
3       references    refs_a not 1 or 2; with pair, refs_b not 1 or 2; without pair,
                      refs_b not 0
15      further       ``more_refs[1]`` above zero and refs_a not 2; ``more_refs[2]`` or
        references    ``more_refs[3]`` above zero without pair; ``more_refs[3]`` above
                      zero and refs_b not 2
4       range         range_y above 24, or range_x above 48 (96 with merged)
5       refinement    refine_x above range_x or refine_y above range_y
6       merged        merged, pair and pairing, and an index group that needs more than
                      two windows. Without further references the job has index group
                      0 only, with one window for each search of picture A and one for
                      each search of picture B that shares no window under the rule of
                      the Window centre section. With further references an index
                      group needs one window per distinct reference address among its
                      searches.
7       GOP           gop_log2 above 4 or gop_level above gop_log2
8       layer         layer 0 with any of predictors 2 to 6 enabled
9       scale         a spatial predictor enabled and src_blocks_x outside 1 to 256 or
                      src_blocks_y outside 1 to 144
10      own field     a present search with an enabled source whose field address equals
                      the record field address of any present search of the job, table
                      searches included
11      distance      predictor 7 enabled and, for a present search (table searches
                      included), dist_cur or dist_src zero or of magnitude above 16
12      producer      for a present search (table searches included) and an enabled
                      source, a producer offset other than 0x80 outside -15 to -1 and 1
                      to 3; a negative offset naming an entry of the same group whose
                      layer is not lower; a positive offset naming an entry that is not
                      of the same group with a lower layer
13      aggregate     aggregate set and level_cplus clear
        level
14      aggregate     aggregate set and a refinement region of more than 1,225 vectors,
        region        ``(2 refine_x + 1) * (2 refine_y + 1) > 1225``
16      chroma        ``chroma_weight`` above zero and ``frac_enable`` clear
======  ============  ======================================================================

Rule 15 stands after rule 3 because it is checked in that place, before any rule that
needs the search table. The table is read only when a ``more_refs`` field is above
zero and rules 1, 2, 3 and 15 pass, so a job that fails one of these completes
without a table read. The later rules then apply to the descriptor and the table
together. Index groups are defined in More references per list.

A source is enabled when any of predictors 2 to 6 is enabled (spatial) or predictor 7
is enabled (temporal). Two entries are of the same group when their ``group`` fields
are equal and every entry between them in the ring carries the same ``group`` field,
so a group is one unbroken run of entries. For example, with groups 1, 2, 1 at indices
p, p+1 and p+2, entries p and p+2 are of different groups. A negative offset naming an
entry that has not been fetched since reset or INIT counts as naming another group.
The producer rule for a positive offset is checked when that entry has been fetched;
the job waits for it. The own-field and producer rules are why a pair (P8, B4) takes
its temporal predictor from the previous GOP.

Job order
---------

Among the fetched valid jobs that have not started, the block picks the oldest
group that has one and, in it, the lowest layer whose producers have all started
(ties go to the older entry). A producer is the entry at ring index ``p + offset``
for the job at index p. An invalid job counts as started and completed with an
error. Searches are issued one job at a time, in start order. The next job starts
once the previous one has sent the last stripe request of its last pass (see
Passes), so its predictor reads and first window fills overlap the previous job's
last stripe.

A chain of positive offsets can name an entry that the four-job table cannot hold
while the oldest job waits. For example, p (layer 2) names p+1 (+1) and p+1 (layer 1)
names p+4 (+3): p+4 is fetched only after p completes, and p waits for p+1. When the
table holds four jobs, none is in flight and none can start, the oldest job fails
with reason 12 and completes like any invalid job. The table then moves on, and the
consumers of the failed job report source failed.

Before a stripe of a job reads a source field whose producer is in flight, the block
waits until the producer's records covering the needed block rows have their write
responses. Rows are needed from the top of the source field through the row below
the stripe's last co-located row (clamped to the field). Only the records of the
producer's last pass count, so a consumer of a producer with more than one pass
waits until that last pass has written the rows it needs, whichever pass wrote the
field it reads. A producer that has completed is ready. When any producer of a job
is invalid or has a read or write error, the job still runs and its completion
carries source failed. A producer whose only fault is its own source failed does not
pass it on, because its records are a complete search. A producer named by a
positive offset completes after its consumer in ring order, so the consumer's entry
is written only when every such producer has finished its last write and its status
is known.

Completion entries are written in ring order. A job's entry is written after every
block record, area record and sum write of the job has its response, and CMPL_PROD
and the interrupt move after the entry's own response. The order of record writes
within and across jobs is free, block and area records included, but each record is
written once per job. The watermark that a consumer waits for counts block records only, so
an area record write never releases a consumer, and a source field is always read
from block records.

Jobs of either depth may follow each other in any order, and the searches of one job
may still be in flight when the next job's first searches start. Every search is
computed at the depth of its own job, so a job's records, sums and completion are
those it would have alone. A change of depth between jobs adds no wait beyond an
ordinary job change.

Motion search
-------------

The block computes, for each present search and each 16x16 block, the nine
partition minima defined below. The windows, slots, stripes in memory and schedule
change only the traffic and timing, except where a rule below names the stripe.

Coordinates and edges
~~~~~~~~~~~~~~~~~~~~~

Block (bx, by) has its top-left pixel at (X0, Y0) = (16 bx, 16 by), for bx below
``bw = ceil(W/16)`` and by below ``bh = ceil(H/16)``. Current pixels past the right or
bottom edge repeat the last column or row: ``cur(x, y) = pic(min(x, W-1), min(y,
H-1))``. Reference samples at any integer position are replicated from the nearest
edge pixel: ``ref(x, y) = pic(clamp(x, 0, W-1), clamp(y, 0, H-1))``. Vectors are in
quarter pel unless stated as integer. ``pic`` is the sample value, 0 to 255 for an
8-bit job and 0 to 1023 for a 10-bit job, and the depth d (8 or 10) of a search is
that of its job.

Stripes
~~~~~~~

A stripe is one block row with Level C and two block rows with Level C+ (the last
stripe of an odd bh has one). Stripe t starts at block row r0 (``y0 = 16 r0``) and has
``h`` pixel rows (16 or 32) and n = bw times its block rows blocks.

Predictors
~~~~~~~~~~

Each present search has eight predictors, used when its bit of ``pred_enable`` is set.

====  ====================  ===================================================
i     Predictor             Value before rounding (quarter pel)
====  ====================  ===================================================
0     zero                  (0, 0)
1     window centre         (4 cx, 4 cy)
2     spatial co-located    scaled vector of source block (sbx, sby)
3     spatial left          scaled vector of (max(sbx-1, 0), sby)
4     spatial right         scaled vector of (min(sbx+1, src_blocks_x-1), sby)
5     spatial up            scaled vector of (sbx, max(sby-1, 0))
6     spatial down          scaled vector of (sbx, min(sby+1, src_blocks_y-1))
7     temporal co-located   scaled vector of block (bx, by) of the temporal field
====  ====================  ===================================================

The source vector of a block is the partition 0 vector of its record in the source
field. The spatial co-located block is
``sbx = min(((16 bx + 8) * pos_scale_x) >> 20, src_blocks_x - 1)`` and likewise sby with
``pos_scale_y`` and ``src_blocks_y``; the spatial field's records are in raster order
with ``src_blocks_x`` records per row, and the temporal field's with ``bw`` records
per row. A spatial vector v is scaled to
``sat16((v.x * mv_scale_x + 128) >>> 8)`` and likewise y. A temporal vector is scaled
with ``f = dist_cur * sign(dist_src) * recip[|dist_src|]`` to ``sat16((v.x * f + 8192)
>>> 14)``, where ``recip[k] = round(16384 / k)``:

  16384, 8192, 5461, 4096, 3277, 2731, 2341, 2048, 1820, 1638, 1489, 1365, 1260,
  1170, 1092, 1024 for k = 1 to 16.

``>>>`` is an arithmetic shift (rounding toward minus infinity) and ``sat16``
saturates to -32768 to 32767.

The primary predictor P of a block is predictor 2 when enabled, else predictor 7
when enabled, else (0, 0). P is also the block's cost predictor.

Window centre
~~~~~~~~~~~~~

For each stripe and present search, the block averages the primary predictors of
the stripe's n blocks. With ``Sx`` the sum of their x components,
``R = floor(2^24 / n)`` and ``Ax = (Sx * R) >>> 24``, the unclamped centre is
``cx = 16 * ((Ax + 32) >>> 6)``; likewise ``cy = 4 * ((Ay + 8) >>> 4)``. The centre is
then clamped so that every block column's search range and the window rows overlap
the picture:

* cx to ``[16 * ceil((-Rx - 15) / 16), 16 * floor((W - 1 - 16 (bw - 1) + Rx) / 16)]``
* cy to ``[4 * ceil(-(y0 + h + Ry - 1) / 4), 4 * floor((H - 1 - y0 + Ry) / 4)]``

In a pair job with pairing set, a search of picture B shares the window of the first
search of picture A (list 0 before list 1) whose reference address equals its own and
that no earlier search of picture B has taken. Searches of one picture never share.
Their common centre is ``16 * floor((cxA + cxB) / 32)`` and
``4 * floor((cyA + cyB) / 8)``, from the clamped centres of the two searches, and both
searches use it. With pairing clear, or for references that differ, each search uses
its own centre. A job with further references shares windows by the rule of Windows of
a pass instead.

Search range and candidates
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The range of a block is the integer vectors ``cx - Rx <= vx <= cx + Rx`` and
``cy - Ry <= vy <= cy + Ry``. Its window area is the pixels ``X0 + cx - Rx`` to
``X0 + cx + Rx + 15`` by ``Y0 + cy - Ry`` to ``Y0 + cy + Ry + 15``.

Each enabled predictor is rounded to integer pel, ``(q + 2) >>> 2`` per component, and
clamped into the range. The best predictor b is the enabled predictor with the least
16x16 key (below); with no predictor enabled, b is the centre. The refinement region
is ``(2 rx + 1)`` by ``(2 ry + 1)`` integer vectors with its top-left corner at
``clamp(b.x - rx, cx - Rx, cx + Rx - 2 rx)`` and ``clamp(b.y - ry, cy - Ry, cy + Ry - 2 ry)``.
When rx equals Rx and ry equals Ry the region is the whole range.

The integer candidate set is the enabled predictors together with the region. For
each partition, the integer best is the candidate with the least key for that
partition.

Cost and key
~~~~~~~~~~~~

The SAD of a partition at an integer vector v sums ``|cur(X0 + u, Y0 + w) - ref(X0 +
u + v.x, Y0 + w + v.y)|`` over the partition's pixels. The cost is the SAD plus the
vector cost of the quarter-pel vector q against the cost predictor P::

  LT[i]  = lambda * COST_TABLE[i]                   (20 bits)
  dx     = min(|q.x - P.x|, 63), dy = min(|q.y - P.y|, 63)
  mvcost = (LT[dx] + LT[dy] + 8) >> 4
  cost   = SAD + mvcost

The key orders candidates by cost, then by ``|q.x| + |q.y|``, then by q.y, then by q.x,
each smaller first. Two candidates with the same vector have equal keys.

Fractional refinement
~~~~~~~~~~~~~~~~~~~~~

With ``frac_enable`` clear, each partition reports its integer best (times four) and
its cost. With it set, each partition is refined on its own in two passes. The half
pass compares the integer best with its eight neighbours at ±2 quarter pel in x, y
or both; the least key is the half-pel best. The quarter pass compares the half-pel
best with its eight neighbours at ±1 quarter pel; the least key is reported. A job
with a chroma weight above zero adds a chroma term to the cost of both passes (see
Chroma term in the cost).

Samples at fractional positions come from the filter with taps ``c[k]``, k = -3 to 4
(FILTER_TAPS bytes 0 to 7), length N and shift s. Here N/2 is the integer quotient,
and every N from 0 to 15 is allowed. Only taps with ``-(N/2 - 1) <= k <= N/2`` are
used; the others count as zero, so N from 8 to 15 uses all eight taps. With ``I`` the
replicated reference:

* ``Hraw(x, y) = sum c[k] I(x + k, y)``; horizontal half sample ``H = clip((Hraw + 2^(s-1)) >> s)``
  at (x + 1/2, y)
* vertical half sample ``V = clip((sum c[k] I(x, y + k) + 2^(s-1)) >> s)`` at (x, y + 1/2)
* diagonal half sample ``D = clip((sum c[m] Hraw(x, y + m) + 2^(2s-1)) >> 2s)`` at
  (x + 1/2, y + 1/2)

where ``clip`` limits to 0 to 2^d - 1 (255 or 1023) by the depth of the search, ``>>``
is arithmetic and every rounding term is zero when s is zero. Sums are exact. With
8-bit samples Hraw needs 19 bits with sign and the diagonal sum 29; with 10-bit
samples Hraw needs 21 bits with sign (eight taps of -128 on samples of 1023 give
-1,047,552) and the diagonal sum 31 (1,072,693,248 at most), 32 with its rounding
term. For example, with every tap 127, N = 8 and s = 10, a 10-bit area of 1023 gives
``Hraw = 1,039,368`` and ``H = clip(1015) = 1015``. At a quarter position (a, b),
in quarter units, with one or both components odd, the sample is the rounded average
``(S1 + S2 + 1) >> 1`` of two even positions: (a - 1, b) and (a + 1, b) when only a is
odd; (a, b - 1) and (a, b + 1) when only b is odd; (a - 1, b - 1) and (a + 1, b + 1)
when both are odd.

A fractional candidate is used only if every integer sample it needs lies in the
block's window area. Per axis, a candidate with a fractional component uses the
samples from ``N/2 - 1`` before to ``N/2`` after the integer part of the partition's
pixels, and one with an integer component uses exactly the partition's pixels. For N
below 2 these margins are those of N = 2, so that a quarter sample never averages an
integer pixel outside the area.

Bi-prediction
~~~~~~~~~~~~~

For a picture with two references, the block forms ``B = (P0 + P1 + 1) >> 1`` per pixel
from the 16x16 predictions at the reported 16x16 vectors of list 0 and list 1, and its
cost ``SAD(cur, B) + mvcost(q0, P of list 0) + mvcost(q1, P of list 1)``. The list-1
record carries this cost with bi valid set. List-0 records and records of pictures
with one reference have bi valid clear and a zero bi cost. With further references
the pairs are formed per reference index (see Bi-prediction by index).

With 10-bit samples a 16x16 SAD is below 2^18 and, without the chroma term, every
block and bi-prediction cost below 2^19, so the 20-bit cost fields of the block record
hold them exactly. The chroma term raises these bounds but keeps them below 2^20 (see
Cost with the chroma term).

Partition aggregation
~~~~~~~~~~~~~~~~~~~~~

With ``aggregate`` set, every present search also reports the nine area partitions
of each 64x64 area. They are integer-pel results built from the 16x16 SADs of the
refinement regions, so they change no block record and need no extra search.
Fractional refinement and bi-prediction do not apply to them.

Area (a, r), for a below ``aw`` and r below ``ah``, holds the blocks (bx, by) with
``4a <= bx <= 4a + 3`` and ``4r <= by <= 4r + 3``. A block exists when ``bx < bw``
and ``by < bh``. The top two block rows of an area are one Level C+ stripe and its
bottom two rows the next, which is why aggregation needs Level C+. Each area
partition is a set of blocks:

====  ============  ==============================================  ==============
p     Partition     Blocks                                          Top-left block
====  ============  ==============================================  ==============
0     64x64         all sixteen                                     (4a, 4r)
1     64x32 top     by = 4r and 4r + 1                              (4a, 4r)
2     64x32 bottom  by = 4r + 2 and 4r + 3                          (4a, 4r + 2)
3     32x64 left    bx = 4a and 4a + 1                              (4a, 4r)
4     32x64 right   bx = 4a + 2 and 4a + 3                          (4a + 2, 4r)
5     32x32 TL      bx = 4a and 4a + 1, by = 4r and 4r + 1          (4a, 4r)
6     32x32 TR      bx = 4a + 2 and 4a + 3, by = 4r and 4r + 1      (4a + 2, 4r)
7     32x32 BL      bx = 4a and 4a + 1, by = 4r + 2 and 4r + 3      (4a, 4r + 2)
8     32x32 BR      bx = 4a + 2 and 4a + 3, by = 4r + 2 and 4r + 3  (4a + 2, 4r + 2)
====  ============  ==============================================  ==============

Let G(b) be the refinement region of block b for the search (the ``(2 rx + 1)`` by
``(2 ry + 1)`` integer vectors placed as in Search range and candidates), and
SAD16(b, v) the 16x16 SAD of block b at integer vector v. The SAD of a partition at
v is the sum of SAD16(b, v) over its blocks. Predictors are not candidates of their
own here. A predictor vector counts only as a member of the regions.

The candidate sets are:

* Partitions 1, 2 and 5 to 8 lie in one stripe. Their candidate set C(p) is the
  intersection of G(b) over the partition's blocks.
* The carried list L holds the ``min(4, |C(1)|)`` vectors of C(1) with the least
  64x32-top keys, in increasing key order. L is empty when partition 1 is invalid.
* C(0) is the vectors of L that lie in G(b) for each of the eight blocks of the
  bottom stripe. C(3) is the vectors of L that lie in G(b) for each of the four
  blocks of partition 7, and C(4) likewise with partition 8.

A partition is valid when all its blocks exist and its candidate set is not empty.
Because L is empty without a valid partition 1, partitions 0, 3 and 4 also need a
valid 64x32 top.

The cost predictor of a partition is the primary predictor P of its top-left block.
Cost and key follow the Cost and key section with the partition's SAD and cost
predictor. For the quarter-pel vector ``q = 4v`` the cost is ``SAD + mvcost(q, P)``,
and the key orders by cost, then ``|q.x| + |q.y|``, then q.y, then q.x. Two different
vectors never have equal keys, so L and every result are unique. Each valid
partition reports the vector of its candidate set with the least key, as q, with its
cost.

For example, take ``rx = ry = 2``, so every region is 5 by 5, and an area whose top
stripe blocks all have their region from (-2, -2) to (2, 2) except block
(4a + 3, 4r + 1), whose region runs from (0, 1) to (4, 5). Then C(1) is the six
vectors from (0, 1) to (2, 2) and L holds the four of them with the least 64x32-top
keys, while partition 5 still has all 25 vectors of its blocks' common region.

More references per list
------------------------

This section is new in release 1.3. A block of release 1.2 ignores word 30, so
software must keep word 30 zero unless the ID register reads ``0x574D0103``.

Each list of a current picture names up to four references. Reference index 0 of a
list is its search in the descriptor, and the ``more_refs[s]`` further references of
the list of search s are the searches (s, 1) to (s, ``more_refs[s]``) of the search
table, so a job has up to sixteen searches. A job whose ``more_refs`` fields are all
zero reads no table and gives exactly the reads, records, sums and completion of
release 1.2.

Every present search, whatever its index, is computed by the rules of Motion search
with its own reference, record field, source fields, producer offsets and distances.
It writes its own record field, and its own area field when ``aggregate`` is set.
The 10-bit, fractional and aggregation rules apply to every search. What the further
references change is how the searches are walked (in passes), which searches share a
window, and where bi-prediction and the sums of each reference index go.

Passes
~~~~~~

Index group i is the set of present searches (s, i) for s = 0 to 3. Index group 0
always exists, and index group i above zero exists when some ``more_refs`` field is
at least i. A pass walks once over every stripe of the current pictures that its
searches belong to, with the job's Level C or C+ stripe height, and runs the searches
of the index groups it holds for every block. A pass holds at most:

* eight searches, or four with ``aggregate`` set
* four windows, or two with ``merged`` set, counted as in Windows of a pass

The block plans the passes when it fetches the job. The first pass takes index group
0 and then, in index order, every further index group that keeps the pass within both
limits. Each following pass starts with the lowest index group left over and takes
the remaining ones in the same way. An index group is never split. In a pair job with
``pairing`` clear the two pictures are planned apart: picture A's index group i is
(0, i) and (1, i), picture B's is (2, i) and (3, i), and all passes of picture A come
before those of picture B. An index group without a present search, such as
picture A's index group 1 when only picture B has further references, takes no pass.
Passes are numbered from 0 in this order and walked one after the other.

A later index group can join a pass that an earlier one did not fit. For example, a
B picture with list 0 {P0, P-8, P-16, P8} and list 1 {P8, P16, P24, P0} has index
groups on {P0, P8}, {P-8, P16}, {P-16, P24} and {P8, P0}. Pass 0 takes index groups
0 and 1 (four windows), skips index group 2, which would need six, and takes index
group 3, whose references it already has (four windows, six searches). Pass 1 holds
index group 2 alone.

Every index group fits a pass on its own, because a merged job whose index group
needs more than two windows fails with reason 6. A job therefore has at most four
passes, or eight in a pair job with pairing clear. A merged pair with pairing clear
and four references per list, on eight different pictures for each current picture,
has eight, because each index group of a picture names two references and so fills a
merged pass. A job without further references has one pass, or two (picture A, then
B) in a pair job with pairing clear, which are the walks of release 1.2.

Within a pass the walk order is that of release 1.2 with the index groups added:
stripe by stripe, column by column, and in one column the top block, the bottom block
(Level C+), picture A before B and, for one block and picture, the pass's index
groups in index order with list 0 before list 1. Record writes may still leave in any
order (see Job order). The next pass's predictor reads and first window fills may
overlap the last stripe of the pass before it, as they do at a job boundary.

Windows of a pass
~~~~~~~~~~~~~~~~~

Each pass has its own windows, and no window is kept from one pass for the next. In
a job with further references, all searches of a pass whose ``ref`` addresses are
equal share one window. This holds within one picture and, with pairing set, across
the pair. With pairing clear a pass holds one picture only. The pass then has one
window per distinct reference address among its searches, however many searches
share it. A job without further references keeps the rule of the Window centre
section, in which a search of picture B shares with at most one search of picture A
and searches of one picture never share, so its windows are those of release 1.2.
With ``merged`` set each window is a merged window. How the block places the windows
of a pass in its window memory, chained or not, changes only timing.

In each stripe the searches that share a window use one centre. With n searches
sharing it (n from 1 to 8) and ``(cx_j, cy_j)`` their clamped centres by the Window
centre section, the window centre is::

  cx = 16 * floor((cx_1 + ... + cx_n) / (16 n))
  cy =  4 * floor((cy_1 + ... + cy_n) / (4 n))

The division is exact and floor rounds toward minus infinity, unlike the reciprocal
of the stripe average. Every search that shares the window uses this centre for its
range, its window area and predictor 1. For n = 1 it is the search's own centre, and
for n = 2 it is the pair rule of the Window centre section. It never leaves the clamp
interval, because the ends of that interval are multiples of 16 (x) and 4 (y).

For example, three searches with clamped centres (16, 8), (48, -4) and (-32, 4) have
the sums 32 and 8, so ``cx = 16 * floor(32 / 48) = 0`` and
``cy = 4 * floor(8 / 12) = 0``. Four searches with centres (-16, 4), (-16, 8),
(16, -8) and (-32, 12) give ``cx = 16 * floor(-48 / 64) = -16`` and
``cy = 4 * floor(16 / 16) = 4``.

Bi-prediction by index
~~~~~~~~~~~~~~~~~~~~~~

For each picture and index i at which both lists have a search, (0, i) and (1, i) in
picture A or (2, i) and (3, i) in picture B, the block forms the bi-prediction of the
Bi-prediction section from the reported 16x16 vectors and the cost predictors of
those two searches. The list-1 record of index i carries its cost with bi valid set.
A list-1 search with no list-0 search of its index has bi valid clear and a zero bi
cost, like every list-0 record. For example, a B picture with ``more_refs`` 0 and 2
for its two lists has bi costs in the records of (1, 0), from (0, 0) and (1, 0),
while (1, 1) and (1, 2) have bi valid clear. The two searches of an index always lie
in one pass.

Table sums
~~~~~~~~~~

Each table search has a cost sum, the sum of the 16x16 cost of its block records,
and a bi sum, the sum of the bi-prediction cost of its block records. The bi sum is
zero for a list-0 search and for a list-1 search without a list-0 search of its
index. Both saturate at 2^32 - 1 like the sums of the completion entry, and area
records never add to them. The completion entry keeps reporting index 0 only:
``cost_sum[s]`` of search (s, 0), ``bi_sum_a`` of (1, 0) and ``bi_sum_b`` of (3, 0).

At the end of the pass that ran it, the block writes the two sums of the search in
table entry e into bytes 20 to 27 of the entry, and into no other byte, with one
write:

=========  ===================================================================
Field      Value
=========  ===================================================================
AWADDR     ``64 * table + 32 * e + 16`` (byte address)
AWLEN      0, one beat
AWSIZE     4, 16 bytes
AWBURST    INCR
AWID       0
WSTRB      ``0x0FF0``, bytes 4 to 11 of the beat
WDATA      Bytes 4 to 7 the cost sum and bytes 8 to 11 the bi sum, little-endian.
           The bytes without strobe carry any value.
=========  ===================================================================

The sum writes of a pass are issued after the last block record write of that pass
and before any sum write of a later pass of the same job or of a job that starts
later. Their
order within one pass is free. Every table search of a valid job gets exactly one
sum write per run of the job, also when the job has a read or write error (with the
sums as computed), and an invalid job writes none. A SLVERR or DECERR response on a
sum write marks the job with write error, so its consumers report source failed. The
completion entry waits for the responses of all sum writes (see Job order). Sum
writes never move a watermark.

Abort with passes
~~~~~~~~~~~~~~~~~

Abort ends the pass being walked and drops the passes not yet walked and the sum
writes not yet issued, by the rules of Abort. An aborted job therefore has either its
full completion entry, when the entry's address was accepted before the abort began
(by then every pass and every sum write is done), or none. In the second case it
runs again from DESC_CONS and reads its table again. For a job without a completion
entry:

* Each of its block and area records is undefined.
* Words 5 and 6 of each table entry hold either their contents from before the job
  or the sums of the entry's search at the end of its pass, all eight bytes
  together.
* Sum writes leave in pass order, so if an entry of pass k holds new sums, every
  entry of the passes before k does too.
* Words 0 to 4 and 7 of every entry are unchanged.

A test can fill words 5 and 6 with a pattern that the expected sums do not take,
abort at any point, and find each entry holding the pattern or its expected sums.

Traffic with passes
~~~~~~~~~~~~~~~~~~~

Each pass reads as Traffic rules state for its own windows and pictures. In every
stripe each window of the pass reads its tiles once, and each picture with a search in
the pass reads its current blocks once. The read-once rule of the requirements reads
each reference row once per stripe in Level C+, and with pairing once per stripe for
the pair. A job with further references keeps that rule whenever all its index groups
fit one pass, for one picture or for a pair with pairing set. A job that needs more
than one pass departs from it: it reads a reference once per stripe of every pass that
names it, and its current blocks once per pass. This happens when its index groups
together name more than four distinct references (two when merged) or hold more than
eight searches (four with ``aggregate``), counting one picture only in a pair job with
pairing clear.

The three examples below give the pass plan and the window reads per stripe. A
window read is one window's tiles for one stripe, as in Traffic rules.

A B picture with list 0 {P0, P-8, P8, P16} and list 1 {P8, P16, P0, P-8} has
``more_refs`` 3 and 3 (word 30 is ``0x0F``). Its six table entries, read in three
bursts, are (0, 1) P-8, (1, 1) P16, (0, 2) P8, (1, 2) P0, (0, 3) P16 and (1, 3) P-8.
Its four index groups name four references in eight searches, so they fit one pass:

====  ============  ====================================================  ========
Pass  Index groups  Windows and the searches that share them              Searches
====  ============  ====================================================  ========
0     0, 1, 2, 3    P0 (0, 0) (1, 2); P8 (1, 0) (0, 2);                    8
                    P-8 (0, 1) (1, 3); P16 (1, 1) (0, 3)
====  ============  ====================================================  ========

Each reference is read once per stripe, four window reads in all, and each current
block once. With ``aggregate`` set a pass holds four searches, so index groups 0 and
1 take pass 0 and index groups 2 and 3 pass 1, both on the same four references.
That is eight window reads per stripe and each current block read twice.

A pair job (B1, B3) with pictures A = B1 and B = B3 and two references per list has
``more_refs`` 1, 1, 1 and 1 (word 30 is ``0x55``) and four table entries in two
bursts. B1 searches list 0 {P0, P-8} and list 1 {B2, B4}, and B3 searches list 0
{B2, P0} and list 1 {B4, P8}. With pairing set, index group 0 names P0, B2 and B4,
and index group 1 names P-8, B4, P0 and P8. Together they name five references, so
index group 1 takes a pass of its own:

====  ============  ====================================================  ========
Pass  Index groups  Windows and the searches that share them              Searches
====  ============  ====================================================  ========
0     0             P0 (0, 0); B2 (1, 0) (2, 0); B4 (3, 0)                 4
1     1             P-8 (0, 1); B4 (1, 1); P0 (2, 1); P8 (3, 1)            4
====  ============  ====================================================  ========

Per stripe the job reads P0 and B4 twice and B2, P-8 and P8 once, which is seven
window reads for five references, and every current block of B1 and B3 twice. With
pairing clear each picture fits one pass. The pass of B1 has windows on P0, B2, P-8
and B4, and the pass of B3 on B2, P0, B4 and P8, so the job makes eight window reads
per stripe and reads each current block once.

A B picture with list 0 {P0, P-8, P-16, P-24} and list 1 {P8, P16, P24, P32} names
eight references, with ``more_refs`` 3 and 3 and six table entries. Index groups 0
and 1 fill pass 0 with four windows. Index group 2 would raise it to six, and so
would index group 3, so both take pass 1:

====  ============  ====================================================  ========
Pass  Index groups  Windows and the searches that share them              Searches
====  ============  ====================================================  ========
0     0, 1          P0 (0, 0); P8 (1, 0); P-8 (0, 1); P16 (1, 1)           4
1     2, 3          P-16 (0, 2); P24 (1, 2); P-24 (0, 3); P32 (1, 3)       4
====  ============  ====================================================  ========

Each reference is still read once per stripe, eight window reads in all, because no
reference is named in both passes, but every current block is read twice. The plan
is the same with ``aggregate`` set.

Version and register header
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A block that implements this section reads ``0x574D0103`` in its ID register. The
register header gives that value as ``WME_ID_VALUE`` and has the names below.

=================================  ===============  ===============================
Name                               Value            Meaning
=================================  ===============  ===============================
``WME_DESC_W_TABLE``               ``29u``          Descriptor word of ``table``
``WME_DESC_W_MORE_REFS``           ``30u``          Descriptor word of ``more_refs``
``WME_DESC_MORE_REFS_SHIFT(s)``    ``2u * s``       Field of search s in word 30
``WME_DESC_MORE_REFS_MASK(s)``     ``0x3u << 2s``   Mask of that field
``WME_MORE_REFS_MAX``              ``3u``           Further references per list
``WME_TABLE_ENTRY_BYTES``          ``32u``
``WME_TABLE_ENTRIES_MAX``          ``12u``
``WME_TABLE_W_REF``                ``0u``           Entry words
``WME_TABLE_W_RECORD``             ``1u``
``WME_TABLE_W_SPATIAL``            ``2u``
``WME_TABLE_W_TEMPORAL``           ``3u``
``WME_TABLE_W_LINKS``              ``4u``           Producer offsets and distances
``WME_TABLE_W_COST_SUM``           ``5u``
``WME_TABLE_W_BI_SUM``             ``6u``
``WME_TABLE_SPATIAL_PROD_SHIFT``   ``0u``           Byte fields of word 4
``WME_TABLE_TEMPORAL_PROD_SHIFT``  ``8u``
``WME_TABLE_DIST_CUR_SHIFT``       ``16u``
``WME_TABLE_DIST_SRC_SHIFT``       ``24u``
``WME_REASON_FURTHER_REFERENCES``  ``15u``          Validation reason 15
=================================  ===============  ===============================

Chroma term in the cost
-----------------------

The RTL of this release does not implement the chroma term yet, and the ID register
stays at ``0x574D0103`` until it does. This section is new in release 1.4. A block of
release 1.3 ignores bits 13:8 of word 30, so software must keep them zero unless the
ID register reads ``0x574D0104``.

A job can add the two chroma components of its 4:2:0 pictures to the cost of the
fractional refinement. The descriptor field ``chroma_weight`` (wc, 0 to 63, in
sixteenths) sets the weight of the chroma SAD against the luma SAD. The integer search
stays luma only: its candidates, its keys, the best predictor, the refinement region
and the integer best of each partition are those of the same job with wc zero, and so
are the area records. The term enters the half and quarter passes, so it changes the
reported vectors and costs of the block records and the bi-prediction costs. A job with
wc zero reads no chroma and gives exactly the reads, records, sums and completion of
release 1.3. The term applies to every search of a job, table searches included.

Chroma planes
~~~~~~~~~~~~~

Every picture that a job with wc above zero names (both current pictures and every
reference) must also hold a chroma plane. It has ``ceil(H/2)`` rows of ``ceil(W/2)``
CbCr pairs, interleaved with Cb at the even byte, and is stored in the tile format of
the luma plane with the same stride ``S``. A tile therefore holds 8 pairs
(16 bytes) by 4 chroma rows, and chroma tile column tx lies under luma tile column tx.
The plane starts after the luma planes, at ``C = B + S * ceil(H / 4)`` for an 8-bit
picture and at ``C = B + S * (ceil(H / 4) + ceil(H / 16))`` for a 10-bit picture
(64-byte units). Cb of chroma sample (u, w) lies at byte::

  C * 64 + (w / 4) * S * 64 + (u / 8) * 64 + (w % 4) * 16 + 2 (u % 8)

and Cr at the next byte. A 10-bit picture's chroma plane holds bits 9:2 of each chroma
sample and is followed by a chroma LSB plane at ``CL = C + S * ceil(ceil(H / 2) / 4)``.
It holds bits 1:0 in the luma LSB format, taken over the interleaved bytes, so the low
bits of the byte in column x (x = 2u for Cb and 2u + 1 for Cr) and row w of the chroma
plane are bits ``2 (x % 4) + 1 : 2 (x % 4)`` of the byte at::

  CL * 64 + (w / 16) * S * 64 + (x / 16) * 64 + ((w % 16) / 4) * 16 + (w % 4) * 4 + (x % 16) / 4

The chroma sample is ``4 * msb + lsb``, and an 8-bit job's chroma sample is its byte.
Software must give a picture with its chroma ``S * (ceil(H / 4) + ceil(ceil(H / 2) /
4))`` units of memory at 8 bits and ``S * (ceil(H / 4) + ceil(H / 16) + ceil(ceil(H /
2) / 4) + ceil(ceil(H / 2) / 16))`` units at 10 bits. The plane is ``ceil(W / 16)``
tiles wide, so the luma rule for ``S`` covers it, and bytes past its right or bottom
edge are never used.

For example, with ``W = H = 64`` and ``S = 4`` an 8-bit picture has its chroma plane 64
units after ``B`` and needs 96 units. Cb of chroma sample (5, 9) is byte
``(B + 64) * 64 + 2 * 256 + 16 + 10`` and Cr the byte after it. At 10 bits the chroma
plane starts 80 units after ``B``, so the same Cb is byte ``(B + 80) * 64 + 538``, the
chroma LSB plane starts 112 units after ``B`` and the picture needs 120 units. The low
bits of that Cr (column 11) are bits 7:6 of byte ``(B + 112) * 64 + 2 * 16 + 4 + 2``,
and those of the Cb bits 5:4 of the same byte.

Chroma filter
~~~~~~~~~~~~~

Chroma samples at fractional positions come from a separable four-tap filter with one
set of taps for each of the eight eighth-pel phases and one shift sc. Cb and Cr use the
same filter. The taps sit in ``CHROMA_TAPS[p]`` and the shift in ``CHROMA_CTRL`` (see
Registers). They reset to the bilinear filter with shift 3, in which phase p has the
taps (0, 8 - p, p, 0) and so the word ``(p << 16) | ((8 - p) << 8)``:

=====  ==================  ==============
p      Taps h[p][-1..2]    Reset word
=====  ==================  ==============
0      0, 8, 0, 0          ``0x00000800``
1      0, 7, 1, 0          ``0x00010700``
2      0, 6, 2, 0          ``0x00020600``
3      0, 5, 3, 0          ``0x00030500``
4      0, 4, 4, 0          ``0x00040400``
5      0, 3, 5, 0          ``0x00050300``
6      0, 2, 6, 0          ``0x00060200``
7      0, 1, 7, 0          ``0x00070100``
=====  ==================  ==============

The sample at chroma position (x + px/8, y + py/8), for integer x and y and phases px
and py from 0 to 7, is filtered horizontally first and then vertically, with ``I`` the
chroma samples of one component as defined in Chroma samples of a candidate::

  Craw(x, y) = sum over k = -1..2 of h[px][k] * I(x + k, y)
  C          = clip((sum over m = -1..2 of h[py][m] * Craw(x, y + m) + r) >> 2sc)

where ``r = 2^(2sc - 1)``, and r is zero when sc is zero. ``>>`` is arithmetic, the
sums are exact and ``clip`` limits to 0 to 2^d - 1 by the depth d of the search. Phase
0 is filtered with its own taps like every other phase, so a chroma sample at an
integer position also passes through the filter. With the reset filter it comes out
unchanged, because ``(64 I + 32) >> 6 = I``. With 8-bit samples ``|Craw|`` is at most
``4 * 128 * 255 = 130,560`` (18 bits with sign) and the vertical sum with its rounding
term stays below 2^26 (27 bits with sign). With 10-bit samples ``|Craw|`` is at most
``4 * 128 * 1023 = 523,776`` (20 bits with sign) and the vertical sum at most
``4 * 128 * 523,776 = 268,173,312``, which with a rounding term of at most 2^13 stays
below 2^28 (29 bits with sign).

For example, the reset filter at phase (3, 5) uses h[3] = (0, 5, 3, 0) and
h[5] = (0, 3, 5, 0). With samples 100 and 120 in row y and 80 and 60 in row y + 1 at
columns x and x + 1, ``Craw(x, y) = 5 * 100 + 3 * 120 = 860`` and
``Craw(x, y + 1) = 5 * 80 + 3 * 60 = 580``, and the sample is
``(3 * 860 + 5 * 580 + 32) >> 6 = 5512 >> 6 = 86``.

Chroma samples of a candidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A candidate's chroma vector is its luma quarter-pel vector q read in eighth-pel chroma
units. Each partition p has a chroma partition in Cb and one in Cr, half the size of
the luma partition in each direction, with its origin at the block's chroma origin
(8 bx, 8 by) plus half the partition's luma offset:

====  ==============  ============  ==============
p     Luma partition  Chroma size   Chroma offset
====  ==============  ============  ==============
0     16x16           8x8           (0, 0)
1     16x8 top        8x4           (0, 0)
2     16x8 bottom     8x4           (0, 4)
3     8x16 left       4x8           (0, 0)
4     8x16 right      4x8           (4, 0)
5     8x8 TL          4x4           (0, 0)
6     8x8 TR          4x4           (4, 0)
7     8x8 BL          4x4           (0, 4)
8     8x8 BR          4x4           (4, 4)
====  ==============  ============  ==============

Chroma sample (u, w) of the chroma partition, in chroma coordinates from its origin
(xc, yc), is predicted by the filter sample at integer position
``(xc + u + (q.x >>> 3), yc + w + (q.y >>> 3))`` with phases ``px = q.x & 7`` and
``py = q.y & 7``. An integer luma vector with an odd component is therefore a chroma
half-sample position (phase 4), the half-pel luma candidates use phases 2 and 6 and the
quarter-pel ones the odd phases. For example, q = (-13, 21) gives the integer offset
(-2, 2) and the phase (3, 5) of the filter example. The current chroma sample is
``curc(x, y) = cpic(min(x, CW - 1), min(y, CH - 1))`` with ``CW = ceil(W / 2)`` and
``CH = ceil(H / 2)``, which repeats the last chroma column and row like the luma
current block.

The chroma window area of a block is the chroma columns ``floor(xa / 2)`` to
``floor(xb / 2)`` and rows ``floor(ya / 2)`` to ``floor(yb / 2)``, where xa to xb and ya
to yb are the columns and rows of the block's window area (see Search range and
candidates). A sample that the filter needs outside this area is taken from the
nearest sample of the area, each coordinate clamped on its own. Inside the area, a
sample outside the chroma picture is replicated from the chroma picture's edge, as for
luma. With ``cpic`` the chroma samples of one component and ca to cb, ra to rb the
chroma window area::

  I(x, y) = cpic(clamp(clamp(x, ca, cb), 0, CW - 1), clamp(clamp(y, ra, rb), 0, CH - 1))

The rule of Fractional refinement that decides whether a fractional candidate is used
looks at luma samples only, and every candidate gets its chroma samples by the clamp
above, so the chroma term never removes a candidate. The integer best and the
candidates of the half pass are those of the same job with wc zero, and the quarter
pass uses the same candidates around its half-pel best as that job would around the
same best. Only the costs differ, and with them the choice of the half-pel best.

Cost with the chroma term
~~~~~~~~~~~~~~~~~~~~~~~~~

With ``SAD_chroma`` the sum of ``|curc - C|`` over the Cb and the Cr samples of the
chroma partition, the cost of a partition at quarter-pel vector q is::

  cost = SAD + ((wc * SAD_chroma + 8) >> 4) + mvcost

with SAD the luma SAD of the candidate and mvcost as in Cost and key. This cost
applies to every candidate of the half and quarter passes, and to the integer best as
the half pass compares it with its eight neighbours. The integer search and the best
predictor keep the luma cost of Cost and key. The key orders by this cost, then by
``|q.x| + |q.y|``, then q.y, then q.x, as before. Every reported cost includes the term: the cost fields of the block
record, the bi-prediction cost and the sums of the completion entry and the search
table. With wc = 16 a chroma difference weighs as much as a luma difference. For
example, with wc = 16 and ``SAD_chroma = 37`` the term is ``(16 * 37 + 8) >> 4 = 37``,
so a candidate with SAD 412 and vector cost 9 costs 458. With wc = 5 the same
candidate's term is ``(5 * 37 + 8) >> 4 = 12``.

The cost fields stay 20 bits. At wc = 63 and 10 bits a 16x16 SAD is at most
``256 * 1023 = 261,888`` (below 2^18), the 16x16 chroma SAD at most
``128 * 1023 = 130,944``, so the term is at most ``(63 * 130,944 + 8) >> 4 = 515,592``
(below 2^19), and a vector cost is at most ``(2 * 4095 * 255 + 8) >> 4 = 130,528``
(below 2^17). A block cost is therefore below ``2^18 + 2^19 + 2^17 = 917,504`` (at most
908,008) and a bi-prediction cost, with two vector costs, below
``2^18 + 2^19 + 2^18 = 2^20`` (at most 1,038,536), so both fit the 20-bit fields.

Bi-prediction with chroma
~~~~~~~~~~~~~~~~~~~~~~~~~

For each pair of searches that Bi-prediction and Bi-prediction by index combine, the
block also forms the chroma predictions ``Pc0`` and ``Pc1`` of the two searches: the
8x8 Cb and 8x8 Cr samples of partition 0 at each search's reported 16x16 vector,
filtered and clamped to that search's chroma window area as for its candidates. Their
average ``Bc = (Pc0 + Pc1 + 1) >> 1`` is rounded as the luma average, and the
bi-prediction cost becomes::

  bi cost = SAD(cur, B) + ((wc * SADc(curc, Bc) + 8) >> 4) + mvcost0 + mvcost1

where ``SADc`` sums over the 128 Cb and Cr samples of the block. Which records carry a
bi cost does not change.

Records and validation
~~~~~~~~~~~~~~~~~~~~~~

Bit 490 of every block record of a job with wc above zero is one, and zero with wc
zero. Area records do not change. A job with wc above zero and ``frac_enable`` clear
fails validation with reason 16 (chroma), because without the half and quarter passes
no candidate carries the term. Rule 16 is checked last, after
rule 14. A job that fails it with further references has read its table, because the
table read depends on rules 1, 2, 3 and 15 only.

Jobs with different weights, like jobs of different depth, may follow each other in
any order and overlap at a job boundary. Every search uses the weight of its own job,
and a window filled for a job reads chroma only when that job's weight is above zero.

Traffic with chroma
~~~~~~~~~~~~~~~~~~~

A job with wc above zero reads the chroma tiles of every picture it searches in
addition to the reads of Traffic rules, and a job with wc zero reads none.

Each read of a current block also reads chroma tiles (bx, 2 by) and (bx, 2 by + 1),
the second clamped to the last chroma tile row ``ceil(ceil(H / 2) / 4) - 1``, and at
10 bits the chroma LSB tile (bx, floor(by / 2)), which covers chroma rows
``16 floor(by / 2)`` to ``16 floor(by / 2) + 15``. A current block is therefore six
bursts at 8 bits (four luma and two chroma) and eight at 10 bits (five and three).
The two blocks of a Level C+ column read the same chroma LSB tile, each once.

Each window fill of a stripe reads, for the same tile columns as its luma tiles, the
chroma tiles under the stripe's luma window rows, rows ``floor((y0 + cy - Ry) / 8)`` to
``floor((y0 + h + cy + Ry - 1) / 8)`` that lie in the chroma plane (below
``ceil(ceil(H / 2) / 4)``). At 10 bits it also reads the chroma LSB tiles of rows
``floor((y0 + cy - Ry) / 32)`` to ``floor((y0 + h + cy + Ry - 1) / 32)`` below
``ceil(ceil(H / 2) / 16)``. For example, a Level C+ stripe at y0 = 32 with cy = 4 and
Ry = 16 has window rows 20 to 83, which are luma tile rows 5 to 20, chroma tile rows
2 to 10, luma LSB rows 1 to 5 and chroma LSB rows 0 to 2.

Chroma tiles obey the read-once rule of the luma tiles. Each is read once per
stripe, pass and window, so in Level C+ a reference's chroma tile is read once per
stripe, with pairing once per stripe for the pair, and in a job of several passes once
per stripe of every pass that names the reference. A current block's chroma tiles are
read once per pass that has a search of the picture, with its luma tiles. Chroma
bursts of references count in RD_REF and those of current pictures in RD_CUR.

Throughput with chroma
~~~~~~~~~~~~~~~~~~~~~~

The chroma term adds no cycle to a search, but a search then needs more bytes than the
read port may deliver. The figures below were computed with the traffic rules for the
top-rung pair jobs of the measured results (320 by 720 pictures, ±16 by ±16, Level C+
with pairing, 13,820 searches in five jobs). The reference bytes computed this way
equal the RD_REF counts of ``top_perf_top_41`` and ``top_perf_top10_313``, and the
other reads (source records and descriptors) are the bytes those runs read at the port
less the luma bytes. The term itself has not been run, because the RTL does not
implement it yet.

=====================================  =============  =============
Bytes and cycles per search            8 bits         10 bits
=====================================  =============  =============
Luma bytes                             505.6          636.0
Chroma bytes                           256.8          360.3
Other reads                            111.5          111.5
All reads                              873.9          1,107.8
Bytes a cycle at 64 cycles a search    13.7           17.3
Cycles a search at 13.1 bytes a cycle  66.7           84.6
Cycles a search at 16 bytes a cycle    54.6           69.2
=====================================  =============  =============

Chroma adds 51% to the luma picture bytes at 8 bits and 57% at 10 bits. At 8 bits the
top rungs need 13.7 bytes a cycle against the 13.1 that 64 bursts deliver at 300 cycles
of latency, so they are bound by the burst count at about 66.7 cycles a search. At 10
bits they need 17.3 bytes a cycle, more than the 16 bytes a cycle that the 128-bit read
data bus carries at all, so a search takes at least 69.2 cycles whatever the burst
count, and about 84.6 at 64 bursts. The 960x540 rung, at 326 cycles a search, needs
about 3 bytes a cycle with chroma and stays unbound.

The ladder of the measured results (60 pictures a second, GOP-8) then needs at least the
loads below at 64 bursts. They are the measured loads of release 1.3 plus the extra
cycles of the three top rungs at 66.7 and 84.6 cycles a search. The chroma term on the
960x540 rung adds nothing.

===========================================  ==========  ==========
Rungs with the chroma term                   8 bits      10 bits
===========================================  ==========  ==========
None (release 1.3, measured)                 81.8%       82.2%
960x540 and 1280x720                         82.1%       83.9%
Every rung but 3840x2160                     82.6%       87.8%
Every rung                                   84.6%       103.2%
===========================================  ==========  ==========

So at 8 bits software can use the term on every rung in real time, although at 84.6%
the bound is so close to the 85% load target of the luma ladder that a measured load
may pass it. At 10 bits the ladder with chroma on every rung cannot run at 60 pictures
a second. There the term fits in real time on every rung but 3840x2160, and within
85% only on 960x540 and 1280x720. As a rule of thumb, a search of a job with the term
takes at least as many cycles as its bytes read divided by 13.1 at 64 bursts, and
divided by 16 with any burst count.

Chroma version and register header
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A block that implements this section reads ``0x574D0104`` in its ID register. The
register header keeps ``WME_ID_VALUE`` at ``0x574D0103`` until the RTL does, and gives
the names below.

====================================  ==============================  ======================================
Name                                  Value                           Meaning
====================================  ==============================  ======================================
``WME_ID_CHROMA``                     ``0x574D0104u``                 ID of a block with the chroma term
``WME_DESC_W_CHROMA``                 ``30u``                         Descriptor word of ``chroma_weight``
``WME_DESC_CHROMA_WEIGHT_SHIFT``      ``8u``
``WME_DESC_CHROMA_WEIGHT_MASK``       ``0x3Fu << 8``
``WME_CHROMA_WEIGHT_MAX``             ``63u``
``WME_CHROMA_TAPS(p)``                ``0x0C0u + 4u * p``             Taps of phase p
``WME_CHROMA_PHASES``                 ``8u``
``WME_CHROMA_TAPS_RESET(p)``          ``(p << 16) | ((8 - p) << 8)``  Bilinear taps of phase p
``WME_CHROMA_CTRL``                   ``0x0E0u``
``WME_CHROMA_CTRL_RESET``             ``0x3u``
``WME_CHROMA_SHIFT_MASK``             ``0x7u``                        Shift sc in ``CHROMA_CTRL``
``WME_CHROMA_PLANE_OFFSET(s, h, d)``  ``C - B``                       Chroma plane of a picture of stride s
                                                                      and height h, d = 1 at 10 bits
``WME_CHROMA_LSB_OFFSET(s, h)``       ``CL - C``                      Chroma LSB plane behind it
``WME_RECORD_CHROMA_BIT``             ``490u``                        Chroma term was on
``WME_REASON_CHROMA``                 ``16u``                         Validation reason 16
====================================  ==============================  ======================================

Traffic rules
-------------

The tests count traffic at the AXI port through the counters above.

Each window fill of a stripe reads the tiles of its reference that lie in the
picture, for tile columns ``cx/16 - ceil(Rx/16)`` to ``bw - 1 + cx/16 + ceil(Rx/16)``
and tile rows ``floor((y0 + cy - Ry) / 4)`` to ``floor((y0 + h + cy + Ry - 1) / 4)``,
each tile once per stripe, pass and window. A search's window is its own, the shared
window of a pair, or with further references the window that it shares with the
searches of its pass on the same reference (see Windows of a pass). Each current
block is read as exactly four tile bursts per block, picture and pass that has a
search of the picture, at tile rows 4 by to 4 by + 3 clamped to the last tile row of
the picture, so a block past the bottom edge reads the last tile row more than once.

A 10-bit job also reads LSB tiles. A window fill reads, for the same tile columns, the
LSB tiles of rows ``floor((y0 + cy - Ry) / 16)`` to
``floor((y0 + h + cy + Ry - 1) / 16)`` that lie in the picture (below
``ceil(H / 16)``), each once per stripe, pass and window, so a window whose rows do
not start on a multiple of 16 reads a partly used LSB tile at its top or bottom. Each
read of a current block also reads LSB tile (bx, by) once, so a 10-bit block is five
bursts. LSB bursts of references and current pictures are counted in RD_REF and RD_CUR
like the MSB bursts. An 8-bit job reads no LSB tile. A job with a chroma weight above
zero also reads chroma tiles with every window fill and current block, counted in
RD_REF and RD_CUR and read once by the rules of the luma tiles (see Traffic with
chroma).

A source record is read at most once per stripe and search. Descriptors are read as
two bursts each. A search table of E entries is read once per fetch of its job as
``ceil(E / 2)`` bursts, at most six, at ``64 * table + 64 k`` for k below
``ceil(E / 2)``. They go out in any order among themselves, after both bursts of the
descriptor have returned and before the first burst of the next descriptor.

Errors
------

A SLVERR or DECERR response on a picture or source read, LSB and chroma bursts
included, marks the job with read error; on a block or area record write or a sum
write, write error.
A job with read error still writes all its block and area records and its sum writes.
The job still runs to its end with the data that arrived, and later jobs are
unaffected. An error on a descriptor or search table read or on a completion write is
a fault: the block sets FAULT_STATUS, FAULT_ADDR, HALTED and the FAULT interrupt,
leaves CMPL_PROD and DESC_CONS unchanged but for a completion entry already
begun, and stops fetching and completing. The
block takes the fault two cycles after the first error beat is accepted, and requests
no descriptor or table read after that. A descriptor or table read requested up to
then is still presented, in order behind at most one other queued read, completes,
and its data is discarded. A job whose descriptor or table read returned an error
never runs. Jobs that passed validation before the fault keep
running and their records are written, but they cannot complete, so BUSY stays set.
Descriptors fetched but not yet checked are dropped. A completion entry begun up to
the cycle of the fault is still written and moves CMPL_PROD and DESC_CONS on an OKAY
response. Its address is presented at most three cycles after the fault, or later only
behind writes queued before it, and no other completion entry is presented. While HALTED
is set, a further error leaves FAULT_STATUS and FAULT_ADDR unchanged. To recover,
software writes ABORT, waits for ABORT_DONE and then writes INIT.

Abort
-----

Writing CTRL.ABORT sets STATUS.ABORTING and clears ENABLE. The block stops fetching
descriptors and issuing reads and searches, drops the work of every job that has no
completion entry yet, and discards read data that returns, chroma bursts included,
and an error response among it is no fault. The abort begins in the cycle after the
handshake of the ABORT write. A write address queued before then is presented in that
cycle, and up to two reads queued before then are presented in order, each once
ARREADY has taken the one ahead. No other read or write address is presented during
the abort.
Queued block and area records and sum writes whose write address has not been issued
are dropped, and so are area results still being aggregated and passes not yet walked.
A record or sum write whose write address was accepted gets all its data beats. A beat
of a record or sum write first presented in a cycle after the abort began carries
WSTRB zero, and a beat already presented keeps its data and strobes until it is
accepted, as AXI requires. A completion entry
whose address was accepted is completed normally and moves CMPL_PROD if its response
is OKAY. An entry whose address was not accepted when the abort began is not written:
if its address is already presented, the burst completes with WSTRB zero and CMPL_PROD
does not move. Its job runs again from DESC_CONS. When every read and write burst has
its last beat and response, the abort ends: ABORTING clears, ABORT_DONE is set, the
job table is empty, and DESC_CONS names the first job without a completion entry.
Setting ENABLE then resumes fetch from DESC_CONS. Records of aborted jobs are
undefined, and their table sums are as Abort with passes states. To drop the jobs that
were not completed instead, software sets DESC_PROD back to DESC_CONS after ABORT_DONE
and before it sets ENABLE, and may then rewrite those entries.

Requests that meet
------------------

* Register write and a hardware update of the same register in one cycle: for
  IRQ_STATUS the set wins; for counters CLEAR_COUNTERS wins; for CTRL.ABORT the write
  takes effect and ENABLE clears.
* DESC_PROD and CMPL_CONS written while the block uses them: the new value is seen in
  the next cycle.
* CHROMA_TAPS or CHROMA_CTRL written while STATUS.BUSY is set: as for the luma filter
  registers, the records of jobs in flight are undefined. Written while it is clear,
  they apply to every later job.
* A source field read and the producer's record writes: ordered by the write
  responses as in Job order.
* Two jobs writing the same record field: the records of the job that starts later
  (see Job order) are written last, because writes leave in issue order on one ID.
  With positive offsets this need not be the later job in ring order.
* Software reading a completion entry: the entry is complete before CMPL_PROD moves,
  and so are the job's table sums.
* A source field that overlaps a record field or a table entry of a job in flight
  without naming it as a producer gives undefined predictors.
* Two searches of one job naming the same record field, in one pass or in two: each
  record of the field ends as the record of one of them, and which one is free. The
  sums of each search are those of its own records.
* A sum write and a block or area record on the same bytes: a sum write leaves after
  every block record write of its own pass and of the job's earlier passes, so over
  those records the sums remain. Against the area records of its pass, the records
  of later passes and those of other jobs, the order is free.
* Two jobs whose table entries lie on the same bytes, for example one table named by
  both: the sums of the job that starts later remain, because sum writes leave in
  pass order across jobs. A table read uses only words 0 to 4 of an entry, which no
  sum write touches, so the sums of one job never change the searches of another.
* A search table on the same bytes as a record or area field of a job that has not
  completed when the table's job is fetched: the searches of the table's job are
  undefined. The job's own record writes do not change its searches, because its
  table is read before it starts, but after an abort it runs again with the table as
  its records left it.

Reset
-----

The block has one clock domain and one reset. While ``rst_ni`` is low, every ready and
valid output is low and ``irq_o`` is low, and no transfer is accepted. After reset all
registers hold their reset values, the rings are at index zero, the job table is empty
and no burst is outstanding. Reset may be asserted at any time. The interconnect
must be reset with the block, or must complete every burst that was outstanding at
reset without presenting its beats or responses to the block after reset is
released. A register access and a descriptor doorbell in the first cycle after
reset are accepted normally.
