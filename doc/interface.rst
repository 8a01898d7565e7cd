.. ===========================================================================
.. interface.rst : ports, registers and memory formats of the codec
.. ===========================================================================

==========================
Peniche-FEC interface
==========================

1 Operation
===========

Peniche-FEC rebuilds erased segments of coded blocks held in external memory.
Software writes 64-byte job descriptors into a submission ring and advances
the submission tail register. The engine fetches descriptors in ring order,
runs each job and writes one 32-byte completion record per job into a
completion ring, in posting order. A job either loads a code profile into one
of four profile slots, decodes a block, encodes a block, resumes the decoding
of a block from a state image (section 11), or aborts an earlier job.

A block of n segments sits at ``block_base + i * stride`` for segment i.
Segments 0 to k − 1 are source segments and k to n − 1 are parity segments.
A DECODE job reads an erasure bitmap naming the segments that were not
received and writes every erased segment that the received ones determine. An
ENCODE job is a DECODE job in which every parity segment is erased and no
erasure bitmap is read. Both write an unrecovered bitmap and then the record.

The block has one clock (``i_clk``, 80 MHz) and one synchronous active-low
reset (``i_rst_n``) shared by the engine and both ports.

2 Ports
=======

The top module is ``pen_top``. Its ports are listed in the table below. Every
output is driven from a register except ``o_pready``, ``o_prdata`` and
``o_pslverr``, which are decoded in the access phase, and ``o_rready`` and
``o_bready``. The AXI valid outputs and ``o_irq`` are registers gated with
``i_rst_n``, and ``o_rready`` and ``o_bready`` are ``i_rst_n`` itself, so all
of them are low in the first cycle of reset.

=============  ====  =====  ==========================================
Port           Dir   Width  Function
=============  ====  =====  ==========================================
i_clk          in    1      clock
i_rst_n        in    1      synchronous reset, active low
i_psel         in    1      APB select
i_penable      in    1      APB enable
i_pwrite       in    1      APB write
i_paddr        in    12     APB byte address
i_pwdata       in    32     APB write data
i_pstrb        in    4      APB write strobes
i_pprot        in    3      APB protection (ignored)
o_prdata       out   32     APB read data
o_pready       out   1      APB ready
o_pslverr      out   1      APB error
o_awid         out   4      AXI write address ID
o_awaddr       out   40     AXI write address
o_awlen        out   8      AXI write burst length
o_awsize       out   3      AXI write beat size, always 4 (16 bytes)
o_awburst      out   2      AXI write burst type, always INCR
o_awcache      out   4      AXI write cache attributes, always 0011
o_awprot       out   3      AXI write protection, always 000
o_awvalid      out   1      AXI write address valid
i_awready      in    1      AXI write address ready
o_wdata        out   128    AXI write data
o_wstrb        out   16     AXI write strobes
o_wlast        out   1      AXI last write beat
o_wvalid       out   1      AXI write data valid
i_wready       in    1      AXI write data ready
i_bid          in    4      AXI write response ID
i_bresp        in    2      AXI write response
i_bvalid       in    1      AXI write response valid
o_bready       out   1      AXI write response ready
o_arid         out   4      AXI read address ID
o_araddr       out   40     AXI read address
o_arlen        out   8      AXI read burst length
o_arsize       out   3      AXI read beat size, always 4 (16 bytes)
o_arburst      out   2      AXI read burst type, always INCR
o_arcache      out   4      AXI read cache attributes, always 0011
o_arprot       out   3      AXI read protection, always 000
o_arvalid      out   1      AXI read address valid
i_arready      in    1      AXI read address ready
i_rid          in    4      AXI read data ID
i_rdata        in    128    AXI read data
i_rresp        in    2      AXI read response
i_rlast        in    1      AXI last read beat
i_rvalid       in    1      AXI read data valid
o_rready       out   1      AXI read data ready
o_irq          out   1      level interrupt, active high
=============  ====  =====  ==========================================

2.1 APB slave
-------------

The slave follows APB4. Every access completes with zero wait states, except
an access held over a reset (section 2.3). A read or write of an address that
is not in the register map completes with ``o_pslverr`` high, reads zero and
changes nothing. An address whose two low bits are not zero is not in the
register map. A write to a read-only
register also completes with ``o_pslverr`` high and changes nothing. A write
to a ring base or size register while ``CTRL.ENABLE`` is set or
``STATUS.IDLE`` is clear completes with ``o_pslverr`` high and changes
nothing. Byte strobes are honoured on every writable register. A write-one-to-
clear register clears the bits that are one in the strobed bytes.

2.2 AXI master
--------------

The master keeps at most 16 read and 8 write transactions outstanding. Every
outstanding read has its own ID (0 to 15), so read data may return in any
order and interleaved across IDs. Writes use IDs 0 to 7, and write responses
may also return in any order. Bursts are INCR with 16-byte beats, at most 16
beats for reads and 64 beats for writes, and never cross a 4 KiB boundary.
Every address is 16-byte aligned. ``o_rready`` and ``o_bready`` are high
whenever the block is out of reset, because buffer space is reserved before
a read is issued. The write address of a burst is issued only once all its
data is held on chip, and the first data beat of a burst is offered in a cycle
after its address handshake. A beat whose strobes are not all set is written
only where the strobe is one.

A response of SLVERR or DECERR is an error. EXOKAY is treated as OKAY. The
effect of an error on each requester is given in section 8.

2.3 Reset
---------

While ``i_rst_n`` is low, ``o_pready`` is low, every AXI valid output is low,
``o_rready`` and ``o_bready`` are low and ``o_irq`` is low. No transfer is
accepted on either port in a cycle in which ``i_rst_n`` is low. The first APB
access may start in the first cycle after ``i_rst_n`` rises and completes as
usual. A transfer whose setup phase came before or during the reset, and whose
access phase is still held when ``i_rst_n`` rises, completes with PSLVERR
after one wait state and has no effect, because its setup phase was lost.

Reset returns every register to the value in section 3, empties the job
contexts, invalidates all four profile slots, clears the statistics and
restarts sequence numbers at 0. RAM contents are not cleared, and nothing in
the engine depends on them. The memory side must be reset together with the
block, because transactions outstanding at reset are abandoned.

3 Registers
===========

The registers are 32 bits wide at the byte offsets below. Reserved bits read
zero and ignore writes. Access types are RO (read-only), RW (read and write),
W1C (write one to clear) and WC (any write clears the register).

=======  ===============  ======  ============  ===================================
Offset   Name             Access  Reset         Content
=======  ===============  ======  ============  ===================================
0x000    ID               RO      0x50454E46    block identifier
0x004    VERSION          RO      0x00010100    major version 1, minor 1
0x008    CTRL             RW      0x00000000    [0] ENABLE
0x00C    STATUS           RO      0x00000002    [0] BUSY, [1] IDLE, [2] RING_ERROR,
                                                [7:4] PROFILE_VALID,
                                                [11:8] CONTEXTS
0x010    IRQ_STATUS       W1C     0x00000000    [0] DONE, [1] RING_ERROR,
                                                [2] ECC_UNCORRECTED,
                                                [3] ECC_CORRECTED
0x014    IRQ_ENABLE       RW      0x00000000    same bits as IRQ_STATUS
0x020    SQ_BASE_LO       RW      0x00000000    [31:4] submission ring base [31:4]
0x024    SQ_BASE_HI       RW      0x00000000    [7:0] submission ring base [39:32]
0x028    SQ_SIZE          RW      0x00000004    [3:0] log2 of entries, 4 to 12
0x02C    SQ_TAIL          RW      0x00000000    [11:0] submission tail (doorbell)
0x030    SQ_HEAD          RO      0x00000000    [11:0] next entry to fetch
0x040    CQ_BASE_LO       RW      0x00000000    [31:4] completion ring base [31:4]
0x044    CQ_BASE_HI       RW      0x00000000    [7:0] completion ring base [39:32]
0x048    CQ_SIZE          RW      0x00000004    [3:0] log2 of entries, 4 to 12
0x04C    CQ_HEAD          RO      0x00010000    [11:0] next entry to write,
                                                [16] phase of that entry
0x050    CQ_TAIL          RW      0x00000000    [11:0] first entry not released
0x060    SCRUB_INTERVAL   RW      0x00000000    [23:0] cycles between scrub reads,
                                                0 stops the scrubber
0x070    JOB_STATUS       RO      0x00000000    [15:0] SEQ, [19:16] PHASE,
                                                [23:20] ATTEMPT, [31] VALID
0x080    STAT_JOBS        WC      0x00000000    records written
0x084    STAT_FAILED      WC      0x00000000    records with an outcome other than
                                                COMPLETE or PARTIAL
0x088    STAT_RECOVERED   WC      0x00000000    recovered source plus restored
                                                parity segments
0x08C    STAT_UNRECOV     WC      0x00000000    unrecovered source segments
0x090    STAT_CRC_FAIL    WC      0x00000000    segments that failed their CRC
0x094    STAT_BUS_ERR     WC      0x00000000    AXI error responses
0x098    STAT_ECC_CE      WC      0x00000000    corrected SRAM words
0x09C    STAT_ECC_UE      WC      0x00000000    uncorrectable SRAM words
0x0A0    STAT_OUT_*       WC      0x00000000    records with outcome code c, at
                                                0x0A0 + 4 * c for c = 0x00 to 0x0C
0x0E0    STAT_RECOV_SRC   WC      0x00000000    recovered source segments
0x0E4    STAT_RESTORED    WC      0x00000000    restored parity segments
0x0E8    STAT_RETRIES     WC      0x00000000    decoding attempts after the first
0x0EC    STAT_LOCATED     WC      0x00000000    segments located by CHECK decoding
0x0F0    STAT_RESUME      WC      0x00000000    records of RESUME jobs
0x0F4    STAT_KEPT        WC      0x00000000    records with KEPT set
0x100    STAT_CE_*        WC      0x00000000    corrected words of SEC-DED source
                                                s, at 0x100 + 8 * s
0x104    STAT_UE_*        WC      0x00000000    uncorrectable words of SEC-DED
                                                source s, at 0x104 + 8 * s
=======  ===============  ======  ============  ===================================

The registers from 0x080 on are the statistics counters of section 3.3. A
write to SQ_SIZE or CQ_SIZE with a value outside 4 to 12 completes with
``o_pslverr`` high and changes nothing. Bits of a ring index register above the ring size are written as
given and ignored by the engine, which uses the index modulo the ring size.

3.1 Control and status
----------------------

Setting ``CTRL.ENABLE`` starts fetching. Clearing it stops the fetch of new
descriptors. A descriptor read requested before the write may still be
issued, and its jobs run. Jobs already fetched run to completion and their
records are written as usual. ``STATUS.BUSY`` is set while any context
holds a job or any transaction is outstanding. ``STATUS.IDLE`` is set when
``CTRL.ENABLE`` is clear and ``STATUS.BUSY`` is clear. ``STATUS.CONTEXTS``
counts the contexts in use (0 to 8). ``STATUS.PROFILE_VALID`` has one bit per
profile slot.

Writing SQ_BASE_LO, SQ_BASE_HI or SQ_SIZE resets SQ_HEAD and SQ_TAIL to 0.
Writing CQ_BASE_LO, CQ_BASE_HI or CQ_SIZE resets CQ_HEAD to 0 with phase 1
and CQ_TAIL to 0. These writes are accepted only while idle (section 2.1).

3.2 Interrupt
-------------

``o_irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.
``IRQ_STATUS.DONE`` is set when a record whose descriptor has the IRQ flag
becomes visible (section 4.3). ``RING_ERROR`` is set when the engine halts on
a completion write error. ``ECC_UNCORRECTED`` and ``ECC_CORRECTED`` are set
on any uncorrectable or corrected SRAM word. A bit that is set in the same
cycle as a software clear stays set.

3.3 Statistics
--------------

The statistics counters saturate at 0xFFFFFFFF. Any write to a WC register
clears the whole register whatever its strobes, and an event in the same
cycle as the write is still counted. Addresses between the counters
(0x0D4 to 0x0DC, 0x0F8 to 0x0FC and from 0x138 on) are not mapped.

A record adds to STAT_JOBS and to exactly one STAT_OUT_* counter, the one of
its outcome (section 6.1), when it becomes visible (section 4.3). Its
``recovered`` and ``restored`` counts add to STAT_RECOV_SRC and
STAT_RESTORED, and their sum to STAT_RECOVERED. Its ``attempts`` minus one,
when above zero, adds to STAT_RETRIES, and its ``located`` count adds to
STAT_LOCATED. A record of a RESUME adds one to STAT_RESUME, and a record with
KEPT set (section 11.4) one to STAT_KEPT. A job discarded after a record write
error adds to none of them. STAT_BUS_ERR counts AXI error responses, one for
a read burst however many of its beats failed and one for a write response,
whether or not a job ends because of them.

The SEC-DED sources are listed in the table below. Each source has a
corrected and an uncorrectable counter, and STAT_ECC_CE and STAT_ECC_UE hold
the sums over the sources.

======  =========  ==================================================
Source  Name       RAMs
======  =========  ==================================================
0       AXI        read reorder buffer
1       CODEMEM    profile memory: edge and pointer pools
2       PEEL       structure phase: variable and check state, record
3       XENG       symbol buffer and CRC state of the data phase
4       INACT      coefficient vectors
5       GFINV      RS recovery matrix
6       SCRUB      background scrubber
======  =========  ==================================================

Words read by the scrubber count under source 6, and words of the same RAMs
read by the loader or a lookup under source 1.

3.4 Running job
---------------

JOB_STATUS shows the DECODE, ENCODE or RESUME job that holds the coding
datapath.
Only one coding job runs at a time (section 9). A LOAD_PROFILE, an ABORT and
a job that completes without running (BAD_DESCRIPTOR, PROFILE_INVALID, or
ABORTED while queued) are never shown. While a job is shown, VALID is set, SEQ
holds its sequence number, PHASE the phase it is in and ATTEMPT the number of
its current attempt, counted from 0 as in section 10.4. While VALID is clear
the whole register reads zero, which is also its value after reset. A read
returns the state of the cycle of its access phase.

VALID is set in the first cycle of the job's first phase, which comes after
its descriptor has been read and before its first AXI request. That phase is
STRUCTURE, or STATE_CLEAR for a DECODE with KEEP and STATE_LOAD for a
RESUME.
It is cleared, and the register reads zero, in the cycle in which CQ_HEAD
advances past the job's record. A job that is discarded after a record write
error (section 8) stays shown, with PHASE at RECORD, until it is discarded.
The next coding job is dispatched only after that, so the register reads
zero for at least one cycle between two jobs.

The phase codes are listed in the table below, with the AXI requests that the
job issues in each phase. A request of the shown job is issued only while
PHASE holds a phase that lists it, and every response to the requests of a
phase has arrived before PHASE changes. A phase without requests in the table
issues none.

====  ============  ==============================================  =====================
Code  Name          Phase                                           AXI requests
====  ============  ==============================================  =====================
0x0   NONE          no coding job is shown                          none
0x1   STRUCTURE     structure phase of an attempt                   erasure bitmap reads
0x2   INVERSION     RS inversion, the end of an RS structure phase  none
0x3   SCRATCH       scratch check, exactly one cycle                none
0x4   DATA          data phase                                      segment, trailer and
                                                                    scratch reads and
                                                                    writes
0x5   LOCATION      location of a wrong segment (section 10.3)      none
0x6   MARK          structure phase after the last CRC failure,     erasure bitmap reads
                    which marks the failed segments erased
0x7   COMMIT        commit step (TRAILERS or CHECK)                 scratch reads, segment
                                                                    writes
0x8   BITMAP_CHECK  check pass of the unrecovered bitmap            none
0x9   BITMAP        unrecovered bitmap written                      bitmap writes
0xA   RECORD        every phase over, record not yet visible        the job's record
0xB   STATE_CLEAR   generation word cleared by a DECODE with KEEP   generation word write
                    (section 11.8)
0xC   STATE_LOAD    state-in read and checked by a RESUME           state-in and
                    (section 11.7)                                  generation word reads
0xD   STATE_SAVE    state image and generation word written         image and generation
                    (section 11.8)                                  word writes
====  ============  ==============================================  =====================

Codes 0xE and 0xF are not used. Within one attempt PHASE only increases, and
phases without work for the job are passed over. A new attempt starts at
STRUCTURE with ATTEMPT one higher, from DATA after a CRC failure or from
LOCATION after a located segment (section 10.4). MARK does not start an
attempt and leaves ATTEMPT unchanged. Every job that is not discarded passes
through BITMAP and then RECORD, and a job that has not failed runs
BITMAP_CHECK before BITMAP. In RECORD, ATTEMPT equals the record's ``attempts`` minus
one. An ENCODE reads no erasure bitmap, so its STRUCTURE phase issues no
request. An ABORT of the shown job, or a lost profile slot, ends the phase in
progress once its responses have arrived, and BITMAP follows.

The three state phases stand outside the order of the codes. STATE_CLEAR
comes once, before the first STRUCTURE of a DECODE with KEEP. STATE_LOAD
comes before every STRUCTURE of a RESUME, so a new attempt of a RESUME starts
at STATE_LOAD with ATTEMPT one higher, and before its MARK, with ATTEMPT
unchanged. STATE_SAVE comes between BITMAP and RECORD of a job with KEEP that
is still COMPLETE or PARTIAL after its bitmap. A RESUME that ends with BAD_DESCRIPTOR after its
first STATE_LOAD (section 5) goes from STATE_LOAD to RECORD without BITMAP.

4 Rings
=======

Both rings are arrays of power-of-two size (16 to 4,096 entries) at a 16-byte-
aligned base. Submission entries are 64 bytes and completion entries 32
bytes. Entry i is at ``base + i * entry_size``. A ring holds at most
size − 1 entries, so head equal to tail means empty.

4.1 Submission ring
-------------------

Software writes descriptors at SQ_TAIL and then writes the new tail to
SQ_TAIL. The engine fetches the entries from SQ_HEAD up to SQ_TAIL while
``CTRL.ENABLE`` is set, a context is free and the engine is not halted. SQ_HEAD
advances past an entry once its descriptor has been read, so software may
reuse every entry behind SQ_HEAD. A fetch reads the entries that the tail
covered when the fetch was issued. A doorbell write during a fetch is
seen by the next fetch. Software must not change an entry between SQ_HEAD and
SQ_TAIL.

Every fetched descriptor receives the next 16-bit sequence number, starting
at 0 after reset and wrapping at 65,536. The sequence number is carried in the
record.

4.2 Completion ring
-------------------

The engine writes record j at CQ_HEAD and then advances CQ_HEAD. Software
reads records and releases them by writing CQ_TAIL. The engine writes a record
only while ``(CQ_HEAD + 1) mod size ≠ CQ_TAIL``. While the ring is full,
completion stalls, and fetch stalls once every context holds a job. A CQ_TAIL
write during a record write takes effect for the next record. The phase bit of
the record written on the first pass through the ring is 1, and it flips each
time CQ_HEAD wraps to entry 0.

4.3 Record visibility
---------------------

A record is written as two single-beat writes. The first beat (bytes 0 to 15)
is written first, and the second beat (bytes 16 to 31), which holds the phase
bit, is issued only after the first beat's write response. CQ_HEAD advances
and ``IRQ_STATUS.DONE`` is set only after the second beat's write response.
Software that polls memory for the phase bit therefore never sees a record
half written, even where the record crosses a 4 KiB boundary. The unrecovered
bitmap of a job, and then its state image (section 11.8), are written, and
their write responses received, before the first beat of its record.

5 Descriptor
============

A descriptor is 64 bytes, little-endian, with the fields below. Fields not
used by an opcode are ignored. Reserved bits are ignored.

======  ======  ======================  =====================================
Offset  Bits    Field                   Use
======  ======  ======================  =====================================
0x00    7:0     opcode                  1 LOAD_PROFILE, 2 DECODE, 3 ENCODE,
                                        4 ABORT, 5 RESUME
0x00    9:8     profile                 slot 0 to 3
0x00    31:16   tag                     software cookie, echoed in the record
0x04    0       TRAILERS                segments carry a CRC trailer
0x04    1       RESTORE_PARITY          DECODE also writes erased parity
0x04    2       IRQ                     set IRQ_STATUS.DONE on completion
0x04    3       CHECK                   DECODE: errors-and-erasures
                                        decoding (section 10)
0x04    4       KEEP                    DECODE, RESUME: write a state image
                                        (section 11)
0x04    11:8    retry limit             re-decode attempts after a CRC
                                        failure or a located segment, 0 to 15
0x08    16:0    segment size T          DECODE, ENCODE, RESUME: payload
                                        bytes
0x08    15:0    edge pool offset        LOAD_PROFILE
0x0C    23:0    stride                  DECODE, ENCODE, RESUME: bytes
                                        between segments
0x0C    14:0    pointer pool offset     LOAD_PROFILE
0x10    39:0    block base              DECODE, ENCODE, RESUME (bytes 0x10
                                        to 0x14)
0x10    39:0    image address           LOAD_PROFILE (bytes 0x10 to 0x14)
0x18    39:0    erasure bitmap address  DECODE, and the arrival bitmap of a
                                        RESUME (bytes 0x18 to 0x1C)
0x20    39:0    unrecovered bitmap      DECODE, ENCODE, RESUME (bytes 0x20 to
                                        0x24)
0x28    39:0    scratch base            DECODE, ENCODE, RESUME (bytes 0x28 to
                                        0x2C)
0x30    15:0    scratch slots           DECODE, ENCODE, RESUME
0x34    15:0    target sequence         ABORT
0x34    23:16   state-in address        RESUME: bits 39:32
0x34    31:24   state-out address       KEEP: bits 39:32
0x38    31:0    state-in address        RESUME: bits 31:0
0x3C    31:0    state-out address       KEEP: bits 31:0
======  ======  ======================  =====================================

A descriptor ends with outcome BAD_DESCRIPTOR, without running, when any of
the following holds:

* the opcode is not 1 to 5;
* for DECODE, ENCODE or RESUME, T is 0, above 65,536 or not a multiple of 16;
* for DECODE, ENCODE or RESUME, the stride is not a multiple of 16, or is less
  than T, or less than T + 16 with TRAILERS;
* for DECODE, ENCODE or RESUME, the block base, unrecovered bitmap address or
  scratch base is not 16-byte aligned, or for DECODE or RESUME the erasure
  bitmap address is not;
* for LOAD_PROFILE, the image address is not 16-byte aligned;
* an ENCODE has CHECK or KEEP set, a RESUME has CHECK set, or a DECODE has
  both CHECK and KEEP set;
* the state-in address of a RESUME, or the state-out address of a DECODE or
  RESUME with KEEP, is not 16-byte aligned;
* a RESUME, or a DECODE with KEEP, has 0 scratch slots.

KEEP is ignored for LOAD_PROFILE and ABORT. The profile is checked when the
job is dispatched. A DECODE, ENCODE or RESUME on a slot that is not valid at
that point ends with PROFILE_INVALID.

A DECODE with KEEP and every RESUME are then checked for overlapping areas,
because the extents need n and k of the profile. The
areas are the half-open byte ranges below, with sums taken without wrapping
at 2^40.

==================  ==========================================================
Area                Range
==================  ==========================================================
block               ``block_base`` to ``block_base + n * stride``
erasure bitmap      ``addr`` to ``addr + 16 * ceil(n / 128)``, also as the
                    arrival bitmap
unrecovered bitmap  ``addr`` to ``addr + 16 * ceil(k / 128)``
scratch             ``scratch_base`` to ``scratch_base + slots * stride``
state-in            ``addr`` to ``addr + 86,096``
state-out           ``addr`` to ``addr + 86,096``
==================  ==========================================================

The job ends with BAD_DESCRIPTOR, without running and without writing a
bitmap, when any of the following pairs overlaps. Two ranges overlap when
each starts below the end of the other.

* the scratch area and the block, the erasure bitmap or the unrecovered
  bitmap;
* for a RESUME, state-in and the block, the unrecovered bitmap or the scratch
  area;
* with KEEP, state-out and the block, either bitmap, the scratch area or, for
  a RESUME, state-in.

State-out takes part only with KEEP, so a RESUME without KEEP may leave that
field at any value. The 86,096 bytes are the largest image (section 11.5).

A RESUME from an ELIM image whose open set is not empty also ends with
BAD_DESCRIPTOR, without writing a bitmap, when it gives fewer than 1 + 2E
scratch slots, E being the erased field of state-in. Those slots hold the
partial values of the chain (section 11.6), and the pairs above protect them
only when the scratch area of the descriptor covers them. E is known only from
the image, so this check follows the state load of the first attempt, once
state-in has passed section 11.7, and comes before the job writes anything.

6 Completion record
===================

A record is 32 bytes, little-endian, with the fields below. Reserved bits are
written as zero.

======  ======  ===================  =========================================
Offset  Bits    Field                Content
======  ======  ===================  =========================================
0x00    15:0    sequence             sequence number of the job
0x00    31:16   tag                  tag of the descriptor
0x04    7:0     opcode               opcode of the descriptor
0x04    15:8    outcome              section 6.1
0x04    16      CAP_ERASURES         more than 4,096 erased variables
0x04    17      CAP_INACT            a 129th inactivation was needed
0x04    31:24   attempts             decoding attempts run
0x08    15:0    recovered            source segments written
0x08    31:16   restored             parity segments written
0x0C    15:0    unrecovered          bits set in the unrecovered bitmap
0x0C    31:16   CRC failures         segments that failed their CRC, summed
                                     over the attempts
0x10    7:0     inactivations        inactivations in the last attempt
0x10    15:8    rank                 rank of the leftover rows
0x10    23:16   located              segments located by CHECK decoding,
                                     summed over the attempts
0x10    31:24   new pivots           section 11.4
0x14    31:0    cycles               cycles from dispatch to the record
0x18    15:0    residual             residual checks of the last attempt
                                     (section 10.1)
0x18    31:16   last located         index of the segment located last, 0
                                     when ``located`` is 0
0x1C    14:0    arrivals used        section 11.4
0x1C    29:15   newly determined     section 11.4
0x1C    30      KEPT                 section 11.4
0x1C    31      phase                section 4.2
======  ======  ===================  =========================================

A record for a descriptor that could not be read (section 8) carries opcode
0 and tag 0.

6.1 Outcomes
------------

The outcome codes are listed in the table below. A job ends at its first
failure, and its outcome is that failure.

====  ==================  =====================================================
Code  Name                Meaning
====  ==================  =====================================================
0x00  COMPLETE            every requested segment was written
0x01  PARTIAL             some erased source segment, or erased parity segment
                          requested by RESTORE_PARITY or, for an ENCODE, any
                          parity segment, was not determined
0x02  CRC_ERROR           a received segment failed its CRC after the last
                          permitted attempt
0x03  BUS_ERROR           an AXI error response
0x04  ECC_ERROR           an uncorrectable SRAM word
0x05  ABORTED             stopped by an ABORT job
0x06  BAD_DESCRIPTOR      section 5
0x07  PROFILE_INVALID     slot not valid, or a profile image was rejected
0x08  SCRATCH_TOO_SMALL   fewer scratch slots than the job needs
0x09  POOL_CONFLICT       profile image overlaps a reserved pool range
0x0A  NOT_FOUND           ABORT target already completed
0x0B  ERRORS_DETECTED     CHECK decoding found a residual check that fails and
                          could not clear it (section 10.4)
0x0C  BAD_STATE           the state-in image of a RESUME is corrupted, stale
                          or disagrees with the descriptor (section 11.7)
====  ==================  =====================================================

An ENCODE is COMPLETE when every parity segment was written, and PARTIAL
when some parity segment was not determined. A DECODE is COMPLETE when every
erased source segment was written and, with RESTORE_PARITY, every erased
parity segment. A RESUME is COMPLETE by the same
rule applied to its erased set (section 11.4). A capacity flag may be set on a
COMPLETE or PARTIAL record. A LOAD_PROFILE is COMPLETE when the slot became
valid. An ABORT is COMPLETE when it found its target.

6.2 Counts
----------

``recovered`` counts the source segments written by the job, ``restored``
the parity segments written, and ``unrecovered`` the bits set in the
unrecovered bitmap. A segment counts as written only when the job completes
with COMPLETE or PARTIAL. A job that fails or is aborted in or after its
structure phase reports recovered and restored as 0. ``inactivations`` and
``rank`` are 0 for RS profiles and for jobs that did not reach the end of a
structure phase. ``located``, ``last located`` and ``residual`` are 0 for a
job without CHECK, and ``residual`` is 0 for a job whose last attempt did
not reach the end of its structure phase.

A DECODE without CHECK and without RESTORE_PARITY whose erased set holds no
source segment requests no segment, so it has no data phase (section 7.3). It reads no
segment payload and no trailer, and writes only its unrecovered bitmap, all
zero bits, and its record. Unless an error fails it, the record is COMPLETE
with recovered, restored, unrecovered and CRC failures 0 and attempts 1, for
a binary and an RS profile alike. ``inactivations`` and ``rank`` of a binary
profile are those its structure phase found.

A binary DECODE with KEEP and no capacity flag is the exception. It runs its
data phase whenever its open set is not empty (section 11.6), so it then
reads the segments that its data phase reads, needs the scratch slots of
section 11.6 and can end with any outcome of a data phase, SCRATCH_TOO_SMALL
and CRC_ERROR included.

The counts of a RESUME are those of a DECODE of its erased set, with the
changes given in section 11.4.

7 Memory formats
================

7.1 Segments and trailers
-------------------------

Segment i occupies T payload bytes at ``block_base + i * stride``. With
TRAILERS, the 16 bytes after the payload hold the trailer. Its first four
bytes are a CRC-32 of the T payload bytes, stored most significant byte first,
and the other twelve are zero when the engine writes them and ignored when it
reads them. The CRC uses the Proximity-1 generator polynomial
X^32 + X^23 + X^21 + X^11 + X^2 + 1 (0x00A00805), from the reference document
*Reliability Options for Data Communications in Future Deep-Space Missions*,
section III-A3. The register is preset to all ones, bits are taken most
significant first within each byte and bytes in address order, and there is
no final inversion. The CRC of the nine ASCII bytes "123456789" under these
rules is 0x92393BE9.

The engine writes only the payload and, with TRAILERS, the trailer beat of a
segment. It never writes a received segment, and it never writes a segment
that the received segments do not determine.

7.2 Bitmaps
-----------

Bit i of a bitmap is bit i mod 8 of the byte at offset i / 8. A bitmap
occupies ``ceil(bits / 128)`` 16-byte beats. The erasure bitmap has n bits,
and its bits at n and above are ignored. The unrecovered bitmap has k bits,
and the engine writes its bits at k and above as zero.

The unrecovered bitmap is written for every DECODE, ENCODE or RESUME that was
dispatched to the coding datapath, before its record. Bit i is set when source
segment i was erased, failed its CRC or was located (section 10.3) in any
attempt, and is not counted as written (section 6.2). For a RESUME, erased
means in its erased set X (section 11.2). Bit i is also set when an uncorrectable SRAM word hides
the state of source segment i from the engine. The one exception is an error
met by the writing pass of the bitmap phase, described below, after which
every other bit keeps the value that the check pass found. When the erasure set is not
known, all k bits are set. That is the case when the erasure or arrival
bitmap could not be read, when the structure phase failed or was stopped by
an ABORT or the scrubber, and for a RESUME when state-in could not be read,
failed the checks of section 11.7 or had its load stopped. No bitmap is
written for BAD_DESCRIPTOR, PROFILE_INVALID or a job aborted before
dispatch.

Every beat of the unrecovered bitmap that reaches memory holds its final
value, and each beat is written once per job. A beat read by software before
the record is visible holds either its earlier contents or its final value,
and the whole bitmap is final once the record is visible. The bitmap is
therefore decided before its first beat is written. A job that has not failed when its bitmap phase starts reads the
state of every segment twice, first in a check pass that writes nothing and
then in a writing pass that writes the beats in address order. An
uncorrectable word found by the check pass fails the job with ECC_ERROR
before any beat is written, and the writing pass then sets the bits of a
failed job. A job that has already failed or been stopped has no check pass,
because an uncorrectable word can then change no bit other than its own.

A word that is corrupted after the check pass has read it, and reads
uncorrectable only in the writing pass, sets the bit of its own segment and
ends the job with ECC_ERROR. Every other bit keeps the value the check pass
found, because earlier beats may already be in memory, and the record reports
recovered and restored as 0, as it does after a bitmap write error. A bitmap
beat that is itself found uncorrectable on its way to memory is not written
(section 8), and the job ends with ECC_ERROR in the same way. The beats after
it are written or not depending on how far the write path had taken them,
and those written hold the values of the check pass. The record's
``unrecovered`` count is that of the bitmap the engine decided, whether or
not each of its beats reached memory.

7.3 Scratch area
----------------

The scratch area is a work area of ``scratch slots`` slots, slot j at
``scratch_base + j * stride``. The engine reads and writes it freely during
the job and leaves its contents undefined, apart from the slots that a kept
state holds (section 11.6). A binary job needs e + r slots, and
an RS job needs e slots with TRAILERS or CHECK and none otherwise, where e is the number
of erased segments in the attempt and r the rank of the leftover rows. A job
has no data phase and needs no slots when its structure phase determines no
erased segment, or when it is a DECODE without RESTORE_PARITY whose erased
set holds no source segment (binary or RS), unless CHECK decoding (section
10.2) or KEEP (section 11.6) runs its data phase. Such a job never ends with
SCRATCH_TOO_SMALL. A job needing more slots than given ends with
SCRATCH_TOO_SMALL before its data phase, having written nothing but its
bitmap. The scratch area must not overlap the block or either bitmap, which
the engine checks only for a job with KEEP and for a RESUME (section 5).

A job with KEEP and every RESUME keep the first beat of scratch slot 0 for
the generation word and count their work slots from slot 1. The slots they
need and the slots that a kept state holds between jobs are given in section
11.6, in place of the counts above.

7.4 Profile image
-----------------

A profile image is read from the image address. It starts with a 32-byte
header of 32-bit words.

======  ======  ==========  ====================================================
Offset  Bits    Field       Content
======  ======  ==========  ====================================================
0x00    7:0     kind        1 binary, 2 RS
0x04    15:0    n           segments
0x04    31:16   k           source segments
0x08    15:0    m           checks (binary), n − k (RS)
0x0C    16:0    E           edges (binary), ignored (RS)
======  ======  ==========  ====================================================

A binary body follows in four sections, each starting on a 16-byte boundary
after the previous one: n + 1 column pointers (32-bit words, bits 16:0), E
column entries (16-bit check indices, packed eight to a beat), m + 1 row
pointers (32-bit words) and E row entries (16-bit variable indices). The
column list of variable v is entries ``colptr[v]`` to ``colptr[v+1] − 1`` and
the row list of check c is entries ``rowptr[c]`` to ``rowptr[c+1] − 1``. The
order within a list is free.

An RS body holds the (n − k) × n parity-check table H over GF(2^8) with field
polynomial 0x11D, one row of n bytes per row of H, each row starting on a
16-byte boundary. Byte j of row i is H[i][j]. The table must be that of an
MDS code, such that H · c = 0 for every codeword c of the code, with symbol j
of a codeword being byte b of segment j for every byte column b.

A load into slot s with edge offset P and pointer offset Q occupies edge pool
words P to P + E − 1 and pointer pool words Q to Q + n + m + 1 for a binary
profile, and edge pool words P to P + (n − k) × ceil(n / 2) − 1 for an RS
profile. The load ends with PROFILE_INVALID when any of these holds:

* kind is not 1 or 2;
* binary: n is outside 32 to 16,384, k is 0 or not below n, m is outside 1 to
  16,384, E is 0 or above 65,536;
* RS: n is above 255, n − k is outside 1 to 32, k is 0, or m differs from
  n − k;
* the occupied ranges leave the pools (65,536 edges, 32,768 pointers);
* a pointer list does not start at 0, decreases, or does not end at E;
* a column entry is not below m or a row entry is not below n;
* the two orders do not hold the same edges, judged by two sums over the
  (variable, check) pairs, ``S1 = Σ (v · 65,536 + c)`` and
  ``S2 = Σ (v + 1) · (c + 1)``, each modulo 2^32.

It ends with POOL_CONFLICT when an occupied range overlaps a range reserved
by another slot. A slot's ranges are reserved while the slot is valid, and
while any job on the slot that was posted before the load is queued or
running. The ranges of the target slot itself are released when its load
starts, because every earlier job on that slot has completed by then
(section 9). The slot is invalid from the start of its load until the load
completes with COMPLETE.

8 Errors
========

The table below gives the effect of an AXI error response, and of an
uncorrectable SRAM word, on each requester.

=========================  =====================================================
Event                      Effect
=========================  =====================================================
descriptor read error      the job completes with BUS_ERROR, opcode 0, tag 0
descriptor ECC error       the job completes with ECC_ERROR, opcode 0, tag 0
profile image read error   the load completes with BUS_ERROR, slot invalid
erasure bitmap read error  the job completes with BUS_ERROR, all bitmap bits set
data read or write error   until the job takes the error response, which it
                           does in the order of its reads (of its writes for
                           a write error), it may still issue requests of its
                           data phase, and after that the bursts of commands
                           already passed to the AXI master. It then drains
                           its transactions, writes its unrecovered bitmap
                           (section 7.2) and completes with BUS_ERROR, and it
                           issues no other request of a later phase
bitmap write error         the job completes with BUS_ERROR
state image error          section 11.9
record write error         the engine halts with STATUS.RING_ERROR
uncorrectable SRAM word    the job drains and completes with ECC_ERROR
=========================  =====================================================

The record of a descriptor that could not be read always sets
``IRQ_STATUS.DONE``, because its IRQ flag is unknown. A beat with an error
response, or an uncorrectable word, is never written to memory.

After a record write error the engine halts. It issues no new fetch, dispatch
or record. The halt takes effect in the first cycle in which
``STATUS.RING_ERROR`` reads as set. A coding job in progress in that cycle
finishes the phase that JOB_STATUS shows (section 3.4), once the responses of
that phase have arrived, and starts no further phase. It is then discarded
without a record, and JOB_STATUS shows it with PHASE at RECORD until the
discard. A job whose PHASE is SCRATCH in that cycle therefore issues no
request of its data phase, and a job halted in DATA makes no commit. The one
exception is BITMAP_CHECK, which is followed by BITMAP as usual, so that a job
that has passed its check writes its bitmap. A job with KEEP that is halted
before its image write starts writes no image. Clearing ``CTRL.ENABLE`` and
setting it again, once ``STATUS.IDLE`` is set, clears ``STATUS.RING_ERROR``.
CQ_HEAD then still points at the record that failed, and fetch resumes at
SQ_HEAD. Software recovers the discarded jobs from the sequence numbers.

The data phase keeps per-segment CRC state in SRAM words that outlive the
attempt that wrote them. An uncorrectable word there fails the job that reads
it with ECC_ERROR and is then rewritten, so it fails no later job. A word left
by an earlier attempt may instead be overwritten before any job reads it, and a
flip in it is then neither counted in the XENG counters nor reported. Which of
the two happens to a flip in such a word is left free.

An uncorrectable word in a profile slot's RAM, found by a job or by the
scrubber, invalidates the slot and fails every running job on it with
ECC_ERROR. A job stopped by the scrubber drains as an aborted job does
(section 9) and writes its bitmap by the rule of section 7.2. A job that is
in its bitmap phase has finished its data writes and keeps its own outcome.
The ranges of the slot stay reserved until its queued and running jobs have
completed.

The scrubber reads one word every ``SCRUB_INTERVAL`` cycles, counting from
its previous read, and writes back a corrected word. A read waits while the
RAM is busy with a load or a job. It walks the column edge range, the row
edge range and the pointer range of each valid slot in turn (for an RS slot
only the column range, which holds the table), and skips a slot while it is
being loaded, so words that were never written are never scrubbed. A
write-back is dropped if the word was written since it was read or the slot
is no longer valid. Corrected and uncorrectable words found by the scrubber
are counted in STAT_ECC_CE and STAT_ECC_UE and set the interrupt bits like
any other SRAM word.

9 Ordering
==========

The rules below fix the outcome wherever requests meet on one resource.

* Dispatch is in posting order. A coding job starts only after every earlier
  job is dispatched, and only one coding job runs at a time. DECODE, ENCODE
  and RESUME are coding jobs.
* A DECODE, ENCODE or RESUME on slot s posted after a LOAD_PROFILE of s waits
  for that load to complete and uses the new image, or ends with
  PROFILE_INVALID when the load failed. A RESUME compares the identity of the
  slot at its dispatch with its image (section 11.7).
* A LOAD_PROFILE of slot s waits until every earlier job on s has completed,
  then runs beside any coding job on another slot.
* Records are written strictly in sequence order, whatever order the executors
  finish in.
* An ABORT acts when it is fetched. A target that is queued completes with
  ABORTED without running. A target that is running stops issuing requests,
  drains its outstanding reads, lets its issued write bursts complete and
  completes with ABORTED. Bursts of commands that it had already passed to
  the AXI master may still be issued, but no request of a later phase.
  A DECODE, ENCODE or RESUME then writes its
  unrecovered bitmap by the rule of section 7.2 for failed and aborted jobs,
  and counts no segment as written. An aborted load that had started leaves its slot
  invalid, and one that had not started leaves the slot unchanged. An ABORT
  whose target has already completed, or was never fetched, ends with
  NOT_FOUND. A DECODE, ENCODE or RESUME in its bitmap phase or writing its
  state image, or one whose last phase ends in the cycle the ABORT is
  evaluated, counts as completed.
  Because only eight contexts exist, an ABORT more than seven jobs after its
  target is fetched only once the target has completed.
* Clearing ``CTRL.ENABLE`` while jobs run lets them finish and write their
  records.
* A job's record is written only after all of its write responses, so the next
  job never reads data that is still being written. This includes the state
  image and generation word of a job with KEEP, so a RESUME posted after it
  reads the whole image.
* A LOAD_PROFILE runs beside coding jobs, and the descriptor fetch and the
  record writes beside both. When a profile image, a ring or a record overlaps
  a state area or a scratch area that a coding job writes, whether each of
  them reads or is overwritten by the old or the new bytes is left free.
  Software must keep them apart.

10 Errors-and-erasures decoding
===============================

A DECODE with CHECK treats every received segment as possibly wrong, because
a segment can arrive with an error that its CRC does not catch, or without a
trailer. The engine tests the redundancy that the erasures leave over, locates
a single wrong received segment, erases it and decodes the block again. Two or
more wrong segments in one stripe are detected and, except in the cases of
section 10.5, not located. CHECK decoding is defined for binary and RS
profiles. The erasure system is that of packet erasure codes in
*Reliability Options for Data Communications in Future Deep-Space Missions*,
section III-C.

10.1 Residual checks
--------------------

At the end of each structure phase the checks of the code fall into the
pivots, which determine erased variables, and the residual checks. A pivot is
the check of a record entry (the check that resolved a peeled variable) or a
pivot source of the dense elimination (section 7 of the unit specification).
Every other check is residual, whatever the determinacy of its variables.
This includes checks free of erasures, leftover rows that the elimination
reduces to zero and leftover rows that it never receives because full rank
was reached.

When a capacity flag is set the job keeps the iterative result (section
6.1), and a check is residual only when it is not the check of a kept record
entry and every erased variable in it is resolved by the kept entries.

The value of a residual check is the XOR of its segments over the decoded
block: received segments as read, erased variables at the values the data
phase computes, with free inactive variables taken as zero and undetermined
peeled variables at their computed value. The value is zero on every byte when
every received segment is right. The number of residual checks equals m minus
the rank of the erased columns of H. Under a capacity flag it equals the number
of checks whose erased variables the kept entries all resolve, minus the
number of kept entries. Either way it does not depend on the order in which
checks were peeled, and it is reported in the record's ``residual`` field.

For an RS profile with e erased segments the residual checks are the
s = n − k − e combinations of table rows that are zero on every erased
column. Residual check q has the coefficient h'(q, j) on received segment j,
and its value at byte b of a stripe is the GF(2^8) sum of h'(q, j) times
byte b of segment j over the received segments (polynomial 0x11D). The value
is zero on every byte when every received segment is right. The record's
``residual`` is s. It is 0 when e exceeds n − k or when the table's erased
columns are not independent, because the job then determines nothing and
checks nothing.

10.2 Data phase
---------------

A CHECK job runs its data phase whenever its attempt has at least one
residual check, even where section 7.3 gives it none: a job with no erasures
(every check is residual and every segment is read), a DECODE that lost only
parity segments without RESTORE_PARITY, and a job whose structure phase
determines no erased segment. A CHECK job with no residual check runs as a
DECODE without CHECK would, with the commit step below.

Every decoded value goes to the scratch area, as with TRAILERS, so a CHECK job
with a data phase needs e + r scratch slots for a binary profile and e for an
RS profile (section 7.3). For each stripe
the engine computes, after the decoded values of the stripe, the value of
every residual check on that stripe and tests it for zero. A commit step then
copies every determined segment that the job writes from scratch to its slot
(with its trailer under TRAILERS), only when no residual check of any stripe
failed and no segment failed its CRC.

Without TRAILERS, the attempt ends at the end of the first stripe in which a
residual check fails. With TRAILERS, the attempt computes and tests nothing
after that stripe, but still reads the remaining stripes of every received
segment that the attempt reads, so that every trailer is compared.

10.3 Location
-------------

An attempt in which a segment failed its CRC tries no location. The segments
that failed are erased in the next attempt, as in section 8, and a residual
check that failed in the same attempt is not acted on.

Otherwise, when a residual check failed, location uses the residual checks
that failed in the first failing stripe. Each check c has the label
λ(c) defined by the steps below on 32-bit words, with ``*`` the product
modulo 2^32 and ``>>`` a logical shift.

.. code-block:: text

   x = 0x9E370000 | c
   x = x ^ (x >> 16)
   x = x * 0x7FEB352D
   x = x ^ (x >> 15)
   x = x * 0x846CA68B
   λ(c) = x ^ (x >> 16)

For example λ(0) = 0x08C635AD and λ(1) = 0xF2A50E6A. The target Λ is the XOR
of the labels of the failing checks of that stripe. Received segment j has the
label sum μ_j, the XOR of λ(c) over the residual checks c whose value an error
in segment j changes, that is over the non-zero entries of column j of the
residual parity-check matrix H'. A segment is located when Λ is not zero and
exactly one received segment has μ_j = Λ. A single wrong received segment
whose error lies in the stripe and that some residual check sees is located,
except when another received segment has the same column of H' (an error in
either changes the same checks, and neither is located) or, with a
probability near n / 2^32, when the labels of two columns collide.

For an RS profile, location uses the syndrome S of the first failing stripe:
the values S(q) of the residual checks q = 0 to s − 1 at the first byte b of
the stripe at which any residual check is not zero. Received segment j is
located when its column h'_j = (h'(0, j), ..., h'(s − 1, j)) is not zero, S
is a non-zero multiple of it (S(q) · h'(a, j) = S(a) · h'(q, j) for every q and a),
and no other received segment has this property. Location is tried only with
s ≥ 3. The outcome does not depend on how the residual checks are formed from
the table rows, because a change of basis multiplies S and every h'_j by the
same invertible matrix.

10.4 Attempts and outcome
-------------------------

A located segment is erased in the next attempt, as a segment that failed its
CRC is, and the block is decoded again from the structure phase. Attempts
after a located segment and after a CRC failure share the retry limit of the
descriptor. The attempts are numbered from 0, and the outcome of an attempt is
decided as follows.

#. A segment failed its CRC: the next attempt follows, or at the retry limit
   the job ends with CRC_ERROR (section 6.1).
#. No residual check failed: the commit step runs and the job ends with
   COMPLETE or PARTIAL.
#. A residual check failed at the retry limit: the job ends with
   ERRORS_DETECTED, without location.
#. A residual check failed below the retry limit: location runs. With a
   located segment the next attempt follows, and otherwise the job ends with
   ERRORS_DETECTED. An RS job with s ≤ 2 runs no location and ends with
   ERRORS_DETECTED, because a residual code of distance 3 or less cannot
   locate one error and still detect two.

A job that ends with ERRORS_DETECTED writes no segment and writes its
unrecovered bitmap as a CRC_ERROR job does, with the bit of every erased,
failed or located source segment set. A located source segment that a later
attempt determines is written with its decoded value, and a located parity
segment only with RESTORE_PARITY. The record reports the located segments
summed over the attempts, the index of the last one and the residual checks of
the last attempt. The commit of an attempt follows only once every residual
check of that attempt has passed.

10.5 Limits
-----------

An error in a segment that no residual check sees cannot be detected (column
j of H' is zero, for example when the erasures leave no residual check, or
when a capacity flag leaves segment j in no residual check). The segments
decoded from such a segment are then written with wrong values, and the record
is COMPLETE or PARTIAL. Errors in several segments in one stripe make a
residual check fail when any byte of its value is not zero. With the same
error bytes in every wrong segment, the failing checks are the XOR of their
columns of H'. With different bytes they depend on the bytes and on the
pivots that the structure phase chose, which this specification leaves free.
When the failing checks match the column of another segment, that segment is
located wrongly and erased, and the residual checks of the next attempt decide
the outcome. If they all pass, the block is written with wrong values. Errors in different stripes are located one at a time,
an attempt each.

For an RS profile whose table is that of an MDS code, as the table of a
Reed-Solomon code is, every column h'_j is non-zero when s ≥ 1, so a single
wrong received segment is always detected, and with s ≥ 3 it is located. With
s ≥ 3 any three columns of H' are independent, so two wrong segments are
never located wrongly. At the first non-zero byte either one of them alone is
wrong and it is located, or both are and nothing is located. Three or more
wrong segments can be located wrongly, and the next attempt decides as above.
With a table that is not MDS these statements hold only where its columns
are independent.

``residual`` tells software how much redundancy was checked.

11 Type-II hybrid ARQ
=====================

A link that loses too much of a block asks the sender for more parity, and
the answer arrives a round trip later, while the engine decodes other blocks.
The engine therefore keeps the elimination state of such a block in a state
image in memory, which software allocates, and a RESUME job continues the
decoding from that image when extra segments arrive, instead of decoding the
block again. Nothing of the block is kept on chip between jobs.

11.1 Chains
-----------

A DECODE with KEEP decodes as before. When it ends with COMPLETE or PARTIAL it
then writes a state image at its state-out address and a generation word in
its scratch area, and its record has KEPT set. A RESUME (opcode 5) names a
state-in image, an arrival bitmap at the erasure bitmap address and, with
KEEP, a state-out address. Bit i of the arrival bitmap is set when segment i
has arrived since state-in was written, and software writes each arrived
segment (with its trailer under TRAILERS) into its slot of the block before it
posts the RESUME. The RESUME takes the arrivals as received, continues from
state-in, writes every requested segment that becomes determined, then its
unrecovered bitmap, with KEEP a new image at state-out, and its record.

A chain is a DECODE with KEEP followed by any number of RESUMEs, each reading
the image that the one before wrote, so two state areas are used in turn. The
last RESUME of a chain may run without KEEP. Jobs on other blocks may run
between the jobs of a chain. From the DECODE until software drops the chain,
the block, the scratch area and both state areas belong to the chain. Only
the jobs of the chain write them, apart from the arrived segments that
software writes into the block, and software must not give them to another
job while the chain may still be resumed, because the partial values kept in
the scratch area would change without the image noticing.

A DECODE with KEEP whose scratch base is that of a chain is the exception. It
drops the old chain and starts a new one in the same areas. Before it writes
any scratch slot it clears the generation word (section 11.8), so every image
of the old chain ends with BAD_STATE from then on, even when the DECODE
itself fails, is aborted or meets a reset.

The descriptor of a RESUME must agree with state-in on the profile slot, T,
stride, block base, scratch base, TRAILERS and RESTORE_PARITY, or the job ends
with BAD_STATE (section 11.7). KEEP, IRQ, the retry limit, the scratch slots,
the unrecovered bitmap address and the arrival bitmap address may differ from
one job of a chain to the next.

11.2 Segment sets
-----------------

An image records two sets of segments of its block.

* The invalid set holds the segments that have no valid value in memory,
  because they were erased and have not been written since.
* The open set holds the segments of the invalid set that are not
  determined. Only the arrival of an open segment adds information.

For a DECODE or RESUME J, let X be the erased set of its last attempt. For a
DECODE, X holds the segments of its erasure bitmap and those that failed their
CRC. For a RESUME, X holds the invalid set of state-in less the arrivals used
(section 11.3), and the segments that failed their CRC. The invalid set of the
image that J writes is X less the segments that J wrote, and its open set is X
less the segments that J determined. A determined parity segment that a DECODE
without RESTORE_PARITY did not write is therefore in the invalid set and not
in the open set.

The image is of kind ELIM when the profile is binary and the last attempt of
J set neither capacity flag, and of kind ERASURES otherwise (an RS profile, or
a capacity flag). An ELIM image holds the reduced elimination state of the
open set. An ERASURES image holds the two sets only.

On an RS profile J determines the segments of X all together or none of them.
They are determined exactly when the last attempt inverted the table on the
columns of X and found those columns independent over GF(2^8), which needs X
to hold at most n − k segments. The last attempt inverts when X holds a
source segment, or when X is not empty and J has RESTORE_PARITY. In every
other case, dependent columns of a table that is not MDS included, no
segment of X counts as determined, and the open set and the invalid set both
equal X. When the segments of X are determined, the open set is empty and the
invalid set holds the erased parity segments if J has no RESTORE_PARITY.

11.3 RESUME
-----------

Each arrival below n falls in one of three classes, and bits at n and above
are ignored.

===================================  ==============================================
Arrival                              Effect
===================================  ==============================================
in the open set of state-in          used, taken as received
in the invalid set, not open         used, taken as received, and read only
                                     from an ERASURES image (see below)
not in the invalid set               ignored, because its segment already has a
                                     valid value
===================================  ==============================================

An arrival that fails its CRC in an attempt stays erased in every later
attempt of the job, and is then not used.

A RESUME from an ELIM image determines exactly the segments of X that the
segments outside X determine by rank, which is what a full decode of the
block with erased set X would give with no capacity limit. It needs only the
arrivals and the values kept in the scratch area, so it reads no segment of
the block other than the used arrivals of the open set. Under TRAILERS each
of them is read in full in every attempt, with its trailer, whether or not it
adds a pivot. Without TRAILERS only those that add a pivot are read. Taken in
index order, a used open arrival adds a pivot when it is not determined by
the segments outside the invalid set of state-in together with the used open
arrivals of lower index. A RESUME from an ELIM image never sets a capacity
flag. It never reads an arrival that is not open, so such an arrival is not
checked against its trailer.

A RESUME from an ERASURES image is a DECODE with KEEP of the block with erased
set X, with every rule of sections 6 to 8 and 11.6, capacity flags included,
whether or not the RESUME has KEEP, except that it never clears the generation
word (section 11.8). It writes an image only with KEEP. It reads every segment
that such a DECODE reads, also those that earlier jobs of the chain read or
wrote. A used arrival that is not open is then a received segment like any
other, read and, under TRAILERS, checked against its trailer wherever the
DECODE reads it.

Either way the RESUME writes every segment of X that it determines and
requests (a source segment, or a parity segment with RESTORE_PARITY), and no
other segment. A segment of X that an earlier job of the chain determined is
a parity segment without RESTORE_PARITY, so it is not written. A RESUME whose
erasure set X is empty, or whose arrivals include no open segment of an ELIM
image, writes no segment and, with KEEP, still writes an image.

Within capacity, elimination with inactivation is exact, so after any chain
of RESUMEs from ELIM images the segments with a valid value are exactly those
that a full decode of everything received so far determines. A reference
model therefore predicts a RESUME from the invalid set of state-in and the
arrivals alone, without the private part of the image.

11.4 Record
-----------

The record of a RESUME has the fields of section 6 and those in the table
below, which are 0 in the record of every other opcode except KEPT, which a
DECODE with KEEP sets.

======  ======  ===================  =========================================
Offset  Bits    Field                Content
======  ======  ===================  =========================================
0x10    31:24   new pivots           pivots added by the arrival rows in the
                                     last attempt, ELIM image only
0x1C    14:0    arrivals used        arrivals taken as received in the last
                                     attempt
0x1C    29:15   newly determined     segments of the open set of state-in,
                                     less the arrivals used, that the job
                                     determined, ELIM image only
0x1C    30      KEPT                 a state image and its generation word
                                     were written (section 11.8)
======  ======  ===================  =========================================

New pivots, arrivals used and newly determined are 0 unless the job ends with
COMPLETE or PARTIAL. An open arrival that failed its CRC is not used, so it
counts as newly determined when the arrivals used determine it. The other
counts keep the meaning of section 6.2, with the erased set X in place of the
erasure bitmap: ``recovered`` and ``restored`` count the segments that the
RESUME wrote, and ``unrecovered`` the source segments of X that it did not
write. For an ELIM image, ``inactivations`` is the inactivation count recorded
in state-in, and ``rank`` is that count less the free columns left after the
job. For an ERASURES image both are those of the structure phase, as for a
DECODE. ``attempts`` and ``CRC failures`` count as for a DECODE.

A RESUME is COMPLETE when every source segment of X, and with RESTORE_PARITY
every parity segment of X, was written.

11.5 State image
----------------

An image is a whole number of 16-byte beats at its 16-byte-aligned address.
It holds a header of four beats, the invalid bitmap, the open bitmap and a
body, in that order. Each bitmap has n bits in ``w = ceil(n / 128)`` beats
laid out as in section 7.2, the invalid bitmap from image offset 0x40 and the
open bitmap from ``0x40 + 16 w``. Bits at n and above are written as zero.
The body follows at ``0x40 + 32 w``. Its content is private to the engine.
Its length in beats is ``1 + u + ceil(u / 4)`` for an ELIM image, u being the
size of the open set, and 0 for an ERASURES image. An ELIM image has at most
4,096 open segments, so the body has at most 5,121 beats and an image at most
5,381 beats (86,096 bytes).

The header is listed in the table below. Its fields are little-endian, and
reserved bits are written as zero and ignored when read.

======  ======  ===================  =========================================
Offset  Bits    Field                Content
======  ======  ===================  =========================================
0x00    31:0    magic                0x50454E53
0x04    7:0     version              1
0x04    15:8    kind                 1 ELIM, 2 ERASURES
0x04    17:16   profile              slot of the job that wrote the image
0x04    24      TRAILERS             flag of that job
0x04    25      RESTORE_PARITY       flag of that job
0x08    31:0    generation           1 for a DECODE, that of state-in plus
                                     one (modulo 2^32, skipping 0) for a
                                     RESUME
0x0C    31:0    identity             profile identity of the slot (section
                                     11.10)
0x10    15:0    n                    segments
0x10    31:16   k                    source segments
0x14    16:0    T                    segment size
0x18    23:0    stride               bytes between segments
0x20    39:0    block base           bytes 0x20 to 0x24
0x28    39:0    scratch base         bytes 0x28 to 0x2C
0x30    15:0    erased               ELIM: size of X of the job that numbered
                                     the scratch slots (section 11.6), and 0
                                     for ERASURES
0x30    31:16   open                 bits set in the open bitmap
0x34    15:0    invalid              bits set in the invalid bitmap
0x34    23:16   inactivations        ELIM: inactivations of that job, and 0
                                     for ERASURES
0x34    31:24   free columns         ELIM: inactive columns that are not
                                     pivot columns, and 0 for ERASURES
0x38    15:0    body beats           length of the body
0x3C    31:0    CRC                  CRC-32 of the image
======  ======  ===================  =========================================

The CRC is that of the segment trailers (section 7.1: polynomial 0x00A00805,
register preset to all ones, bits most significant first within each byte,
no final inversion). It is taken over the bitmaps and the body, from offset
0x40 to the end of the body in address order, and then over the 64 header
bytes in address order with the four bytes of the CRC field taken as zero.
The header comes last because the engine writes it last, once the counts in
it are known. The CRC is stored at 0x3C as a little-endian word.

An ELIM image keeps, for every open segment v, its reduced coefficient
vector over the free columns and which of its two scratch slots holds its
partial value q_v, or that q_v is zero. The value of v is q_v plus the sum
of the values of the free inactive variables that the vector names. The
values q_v stay in the scratch area and are not covered by the CRC.

11.6 Scratch area
-----------------

A job with KEEP and every RESUME use the first beat of scratch slot 0 as the
generation word, and count their work slots from scratch slot 1, so work slot
j is at ``scratch_base + (j + 1) * stride``. The generation word is listed in
the table below. It ties the scratch area to the one image that may be
resumed from it.

======  ======  ===================  =========================================
Offset  Bits    Field                Content
======  ======  ===================  =========================================
0x00    31:0    generation           generation of the live image, 0 when
                                     none is live
0x04    31:0    CRC                  CRC field of the live image, 0 when
                                     none is live
0x08    63:0    reserved             written as zero, ignored when read
======  ======  ===================  =========================================

The work slots of an ELIM chain are numbered from the erased field E of the
header. Work slots 0 to E − 1 and E to 2E − 1 are the two slots of the
erased variable of ordinal 0 to E − 1 of the job that numbered them, its
ordinal being its rank among the segments of X in index order. Work slots
from 2E on are temporary and hold nothing between jobs. A RESUME writes the
new partial value of an open variable into its slot that state-in does not
name, writes temporaries, and writes no other work slot, so state-in stays
valid until a later generation word replaces it.

The scratch slots that a job needs, slot 0 included, are listed in the table
below, with e and r the erased count and rank of the attempt (section 7.3)
and p the new pivots. A job needing more slots than the descriptor gives ends
with SCRATCH_TOO_SMALL before its data phase, as section 7.3 describes,
except that a RESUME from an ELIM image with open segments given fewer than
the 1 + 2E slots that its chain holds ends with BAD_DESCRIPTOR (section 5).

=============================================  ============================
Job                                            Scratch slots
=============================================  ============================
DECODE with KEEP, binary, no capacity flag     1 + 2 e + r
DECODE with KEEP, RS or a capacity flag        1 + the count of section 7.3
RESUME from an ELIM image                      1 + 2 E + 2 p, or 1 when the
                                               open set is empty
RESUME from an ERASURES image                  as a DECODE with KEEP of X
=============================================  ============================

A binary DECODE with KEEP and no capacity flag runs its data phase whenever
its open set is not empty, even where section 7.3 would skip it, so that every
open variable has its partial value in its slot. A RESUME from an ELIM image
runs its data phase exactly when p is not 0, which is when an arrival of the
open set is used, because the first of them always adds a pivot. It needs
1 + 2E slots even with p equal to 0, so that the scratch area of its
descriptor covers every slot that the chain holds. A DECODE with KEEP without
a data phase needs only slot 0. Because p never exceeds the free columns, the
RESUMEs of an ELIM chain need at most ``1 + 2 E + 2 (inactivations − r)``
slots, r being the rank of the job that numbered the slots.

11.7 Checks of state-in
-----------------------

Every attempt of a RESUME reads the header of state-in and the generation
word, then the bitmaps and the body, and checks them before the job writes
anything. The job ends with BAD_STATE when any of the following holds:

* the magic, the version or the kind is not one of the values of section
  11.5, or the kind is ELIM on an RS profile;
* the profile slot is not that of the descriptor, or the identity, n or k is
  not that of the slot when the job is dispatched;
* T, stride, block base, scratch base, TRAILERS or RESTORE_PARITY differs
  from the descriptor;
* the body beats are not 0 for an ERASURES image, or exceed 5,121 for an
  ELIM image;
* the generation of the header is 0, or the generation or the CRC field of
  the generation word differs from the header;
* the CRC of the image read differs from its CRC field.

The header and generation word are checked before the bitmaps are read, and
a failure there reads nothing more. A job that ends with BAD_STATE writes no
segment, no image and no generation word. It writes its unrecovered bitmap
with all k bits set, as a job whose erasure set is not known (section 7.2),
because a bad image gives no trustworthy erasure set. Only the newest image
of a chain passes, so a RESUME queued behind one that failed cannot continue
from an older image whose scratch slots have since been reused.

After a last attempt that ends with a CRC failure, state-in is loaded and
checked once more, so that the bitmap can list the segments that failed. An
error or a failed check in that load leaves the outcome CRC_ERROR, because
that was the first failure, and the bitmap then has all k bits set, because
the erasure set is lost.

The checks catch corrupted and stale images. An image that software has
changed and given a valid CRC is outside this specification.

11.8 Writing an image
---------------------

A DECODE with KEEP clears the generation word before anything else that it
writes. Once the checks of section 5 have passed, and before it reads its
erasure bitmap, it writes the beat at the scratch base with every field 0 and
waits for the write response. No image has generation 0, so from then on no
image whose scratch base this is passes section 11.7 until the job writes
its own generation word. A RESUME never clears the word, because its
state-in must stay the live image until the new one replaces it.

A job with KEEP writes its image after its unrecovered bitmap has been
written without error, and only when it is still COMPLETE or PARTIAL. The
writes are made in the three steps below, and each step starts once every
write of the step before has its write response.

#. The bitmaps and the body, in address order.
#. The header, with its CRC.
#. The generation word, with the generation and CRC of the new image.

The record is written after the write response of the generation word, so
the next coding job, a RESUME of the same chain included, sees the whole
image. KEPT is set when the three steps ended without an error. The image
takes about 1.25 beats an open segment and 2 w beats of bitmaps.

11.9 Errors, aborts and reset
-----------------------------

A RESUME never writes state-in, nor a work slot that state-in names. A RESUME
that fails, is aborted or meets a reset before its generation word is
written therefore leaves state-in valid and its generation word unchanged,
and the same RESUME can be posted again. A segment written by the failed job
holds its determined value, and the next job writes it again.

=================================  ============================================
Event                              Effect
=================================  ============================================
write error on generation clear    the DECODE completes with BUS_ERROR, all
                                   bitmap bits set, and the word holds the old
                                   value or 0
state-in read error                the job drains and completes with BUS_ERROR,
                                   all bitmap bits set
ECC error while loading state-in   the job drains and completes with
                                   ECC_ERROR, all bitmap bits set
CRC failure of an arrival          the arrival stays erased, and the next
                                   attempt starts again from state-in, or the
                                   job ends with CRC_ERROR at the retry limit
                                   (section 11.7 for the load that follows)
write error on the body or header  the job completes with BUS_ERROR and no
                                   generation word is written, so state-in
                                   stays the live image. After an error on
                                   the bitmaps or the body the header is not
                                   written either, and writes already issued
                                   complete
write error on generation word     the job completes with BUS_ERROR, and the
                                   word holds the old value, the new value or
                                   neither, so at most one image passes
                                   section 11.7
ABORT during a RESUME              as for a DECODE (section 9), state-in stays
                                   the live image
reset during a chain               state-in stays the live image unless the
                                   new generation word reached memory before
                                   the reset, and the image that is not live
                                   ends with BAD_STATE
=================================  ============================================

A job counts as completed once its bitmap phase has started, as section 9
states, so an ABORT that arrives while an image is being written ends with
NOT_FOUND and the image is completed. A reset between the header and the
generation word leaves a state-out image with a valid CRC whose generation the
word does not hold, so only state-in can be resumed. An ABORT or a reset
during the clear of a DECODE with KEEP leaves the old word or 0, and no
scratch slot written. The values q_v in the scratch area carry no check of
their own beyond the memory's, and a corrupted q_v gives wrong values with
valid trailers in the segments that a later RESUME derives from it.

11.10 Profile identity
----------------------

When a load completes with COMPLETE, the loader keeps for its slot a 32-bit
identity, the CRC of the trailers (section 7.1) taken over every byte of every
beat of the profile image that the load reads, in address order: the two
header beats and the body beats, padding bytes within them included. A binary
body is ``ceil((n + 1) / 4) + 2 ceil(edges / 8) + ceil((m + 1) / 4)`` beats
and an RS body ``(n − k) · ceil(n / 16)`` beats, with n, k, m and edges from
the image header (section 7.4). A reload of the same image, at any address or
pool offsets, gives the same identity and keeps the images of the slot valid.
Any other image gives another identity, except with a probability near 2^−32,
and makes them stale.
