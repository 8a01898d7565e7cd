.. ===========================================================================
.. units.rst : unit specification of the codec
.. ===========================================================================

==========================
Peniche-FEC units
==========================

1 Structure
===========

The block is split into the units below. Shared types and parameters are in
``pen_pkg``, and ``pen_top`` connects the units by name. Every RAM sits behind
the SEC-DED wrapper of ``pen_edac``. Capacities are parameters of ``pen_top``
with full-size defaults.

===========  ================================================================
Unit         Function
===========  ================================================================
pen_regs     APB4 slave, registers, interrupt, statistics
pen_jobq     descriptor fetch, 8 contexts, dispatch, phases, records
pen_axi      AXI4 master for four read and two write requesters
pen_codemem  profile loader, edge and pointer pools, list lookups
pen_peel     binary structure phase, record, variable state
pen_inact    coefficient vectors over the inactive variables
pen_dense    GF(2) Gauss-Jordan over the leftover rows
pen_gfinv    RS structure phase and recovery matrix
pen_sched    data-phase program of symbol operations
pen_xeng     symbol engine: MAC lanes, symbol buffer, CRC, address fence
pen_edac     SEC-DED codec, RAM wrappers, scrubber
===========  ================================================================

2 Conventions
=============

2.1 Streams
-----------

A stream carries a payload with ``valid`` and ``ready``. A transfer happens in
a cycle in which both are high. Once ``valid`` is high it stays high, with the
payload unchanged, until the transfer. ``valid`` never depends
combinationally on ``ready`` of the same stream. A response port named
``*_rsp_valid`` without a ``ready`` must be accepted in the cycle it is
valid, so its requester keeps room for every request it has outstanding.

2.2 Job control
---------------

``pen_jobq`` drives ``o_job`` (type ``job_t``) for the coding job it runs.
The value is stable from the start pulse of the job's first phase until its
record is written. A start input is a one-cycle pulse, and the unit answers
with a one-cycle ``done`` pulse. Its result output is valid from ``done`` until
the next start.

2.3 Reset
---------

Every control register is reset synchronously by ``i_rst_n``. A unit does not
assert ``valid`` or accept a transfer in a cycle in which ``i_rst_n`` is low,
and it never reads a RAM word it has not written in the current job, except
through a rule that makes the value irrelevant.

3 SEC-DED RAM wrapper (pen_edac)
================================

Every RAM is a ``pen_ecc_sp`` (one port) or ``pen_ecc_tp`` (one read and one
write port). The wrapper adds extended Hamming check bits
(``secded_bits(WIDTH)`` of them) on write and corrects one error or detects
two on read. Corrected data is returned and the stored word is left as it is.
A read is registered out of the RAM and the raw word is registered again
before the decode, so the data is valid two cycles after the request.

The ports of ``pen_ecc_sp`` are listed below. ``pen_ecc_tp`` has
``i_we``, ``i_waddr``, ``i_wdata`` and ``i_re``, ``i_raddr`` in place of the
shared ones. A read of the word being written in the same cycle returns the
old word.

===========  ====  ==================  ========================================
Port         Dir   Width               Function
===========  ====  ==================  ========================================
i_clk        in    1                   clock
i_rst_n      in    1                   reset
i_req        in    1                   access this cycle
i_we         in    1                   the access is a write
i_addr       in    $clog2(DEPTH)       word address
i_wdata      in    WIDTH               write data
o_rvalid     out   1                   read data valid, two cycles after i_req
o_rdata      out   WIDTH               corrected read data
o_ce         out   1                   the read word had one error
o_ue         out   1                   the read word was uncorrectable
===========  ====  ==================  ========================================

Below the wrapper, ``pen_ram_sp`` and ``pen_ram_tp`` map an array of more than
4,096 bits to IHP SG13G2 SRAM macros (RM_IHPSG13_1P_* and RM_IHPSG13_2P_*),
tiling depth and width, and a smaller array to flops. The testbench holds
hand-written simulation models of the macros used, which let it flip stored
bits.

The scrubber (``pen_scrub``) walks the profile RAMs through spare cycles of
their ports. It visits only the ranges of valid slots that are not being
loaded, because RAM contents are random after power-up and an unwritten word
would read as uncorrectable.

Each unit reports its SEC-DED events as ``o_ecc_ce`` and ``o_ecc_ue``, the
number of its RAMs that returned a corrected or uncorrectable word in that
cycle. A unit that reads an uncorrectable word also fails the running job
with ECC_ERROR through its own result.

4 Register file (pen_regs)
==========================

``pen_regs`` implements the register map of the interface specification. It
passes the ring and control registers to ``pen_jobq`` as ``o_cfg`` and
counts the events of ``i_jq_evt``, ``i_bus_err_cnt`` and the SEC-DED inputs
into the statistics. ``o_cfg.sq_reset`` and ``o_cfg.cq_reset`` pulse for one
cycle when a ring base or size register is written. ``o_irq`` is a register.

5 Job queue (pen_jobq)
======================

5.1 Fetch
---------

``pen_jobq`` reads descriptors on read port 0 while ``CTRL.ENABLE`` is set,
the engine is not halted, entries are posted and a context is free. A fetch
reads up to as many consecutive descriptors as there are free contexts,
without wrapping in one request (4 beats a descriptor). Each descriptor is
checked as it arrives, given its sequence number and placed in a context. A
read error completes the job with BUS_ERROR.

5.2 Contexts and dispatch
-------------------------

The 8 contexts are flops. A context holds the parsed descriptor, its sequence
number and its state (queued, running, done with its record fields). Jobs are
dispatched in sequence order: the oldest undispatched context is dispatched
when its executor is free and its profile hazard is clear. A DECODE or ENCODE
goes to the coding datapath, a LOAD_PROFILE to the loader, and an ABORT acts
at once. A job found bad at fetch, or whose profile is invalid at dispatch,
completes without running.

``o_slot_busy[s]`` is set while any context holds a queued or running job on
slot s. The loader uses it to reserve the ranges of other slots.

5.3 Phases of a coding job
--------------------------

A binary job runs the phases below. ``o_sched_start`` carries the phase in
``o_sched_phase``. ``o_sched_failed`` and ``o_sched_unknown`` qualify the
bitmap phase.

#. Structure phase: ``o_peel_start``, wait for ``i_peel_done``. A bus or ECC
   error in ``i_peel_sum`` fails the job. No erased variable skips to step 5.
#. Scratch check: a job with ``erased + rank`` above its scratch slots ends
   with SCRATCH_TOO_SMALL and goes to step 5 with ``failed``.
#. Data phase (PH_DATA). An error fails the job. A CRC error starts the next
   attempt at step 1 with ``o_job.attempt`` incremented and
   ``o_job.crc_erase`` set. When the attempt number equals the retry limit,
   the job ends with CRC_ERROR instead. One more structure phase is then run
   with ``o_job.crc_erase`` set, so that the segments that failed are marked
   erased, and step 5 follows with ``failed``. This last structure phase is not
   counted in ``attempts``, and a bus or ECC error in it fails the job with
   ``unknown``.
#. Commit phase (PH_COMMIT), only with TRAILERS.
#. Bitmap phase (PH_BITMAP), then the record. A failed job runs it with
   ``failed`` set, or ``unknown`` when the erasure bitmap could not be read.

5.4 Records
-----------

Records are written on write port 1 as described in the interface
specification: bitmap responses first, then beat 0, its response, beat 1, its
response, then CQ_HEAD moves and ``o_evt.done`` pulses. A record write error
halts the engine.

6 AXI master (pen_axi)
======================

6.1 Requester ports
-------------------

Read ports 0 to 3 serve the descriptor fetch, the loader, the erasure bitmap
and the data path. A read command names a 16-byte-aligned address and a
number of beats (1 to 4,097). ``pen_axi`` splits it into bursts of at most 16
beats that do not cross 4 KiB and returns the beats on ``o_rd_rsp`` in
address order with ``last`` on the final beat. The response bus is shared and
``o_rd_rsp_valid`` selects the port. Each beat carries ``bus_error`` for an
error response and ``ecc_error`` for an uncorrectable reorder buffer word.

Write ports 0 and 1 serve the records and the data path. A write command names
an address and 1 to 64 beats, and its beats follow on the beat channel in
order. A requester presents a command only when all of its beats are held on
chip and can be offered without a gap. ``pen_axi`` splits the command at
4 KiB and answers with one ``o_wr_rsp_valid`` pulse on the port when every
burst of the command has its response, with ``bus_error`` if any failed.
Write responses on a port are returned in command order, at most one response
a cycle across both ports.

6.2 Transactions
----------------

A read burst is issued only when an ID is free. The ID's 16-beat region of the
reorder buffer (256 words of 128 data bits and the beat's error bit, one read
and one write a cycle) is reserved at
issue, so ``o_rready`` stays high. Free IDs are granted round-robin between
requesters with a command pending. Each requester has an in-order list of its
IDs, and beats are delivered from the head ID of each list, one beat a cycle
in total. Writes use IDs 0 to 7, one per outstanding burst, with the address
issued ahead of or with its first data beat. A requester that lowers ``rd_rsp_ready`` after its
beat has been read from the buffer holds the shared response bus until it
takes the beat, so requesters keep ``rd_rsp_ready`` high while they expect
data. ``o_idle`` is high when nothing is outstanding or buffered. ``o_bus_err_cnt`` counts error responses seen in
the cycle (a read burst counts once).

7 Profile memory (pen_codemem)
==============================

``pen_codemem`` holds the column-order edge RAM (check indices), the
row-order edge RAM (variable indices), both 65,536 words of 16 bits, and the
pointer RAM of 32,768 words of 17 bits, each single-port. The loader reads an
image on read port 1, validates it as the interface specification states and
writes both orders. Pointers are stored relative to the profile's edge base.

A lookup port takes a request ``{slot, index}`` and returns the list of
variable ``index`` (column port) or check ``index`` (row port) as a stream of
``lk_rsp_t`` with ``last`` on its final entry, or a single entry with
``empty`` for an empty list. A list with an uncorrectable word still ends
with ``last`` (or ``empty``). Lists are returned in request order. After the
pointer reads, a port gives one entry a cycle, and a new request may be taken
while the previous list is being returned. Lookups have priority over loader
writes. ``o_prof`` gives each slot's shape and validity.

8 Binary structure phase (pen_peel)
===================================

8.1 State
---------

``pen_peel`` owns four RAMs: variable state (``vstate_t``, one word a
segment), check state (count of unresolved erased variables and XOR of their
indices, one word a check), the ripple queue and record (one word an entry)
and the failed-segment store (one bit a segment). The record holds ``rec_t``
entries ``(v, c)`` in the order variables were resolved. A variable's state
holds its erased, resolved, inactive and zero-vector bits, its erased ordinal
and its record index. The queue and record sit in ``pen_peel_queue``, the
check state in ``pen_peel_chk`` and the variable state in ``pen_peel_var``.

8.2 Phase
---------

On ``i_start`` the phase runs the steps below.

#. Intake. Every variable's state is written, erased from the erasure bitmap
   (read port 2, DECODE) or from ``v ≥ k`` (ENCODE), with ordinals in index
   order. With ``i_job.crc_erase`` a segment that failed its CRC in an
   earlier attempt is erased too.
#. Check build. Check states are cleared, and for every erased variable its
   column list adds one to the count and XORs the index into each of its
   checks.
#. Initial ripple. Checks with a count of one are queued.
#. Peeling. A popped check with count one resolves ``v`` = its XOR field,
   appends ``(v, c)`` to the record, and decrements and XORs ``v`` out of every
   other check of ``v``, queuing those that reach one. A popped check with
   count zero is stale and left as a leftover.
#. Inactivation. When the ripple empties with erased variables unresolved, the
   lowest-index unresolved erased variable is inactivated (pen_inact), and
   peeling continues. Until ``pen_inact`` is present the phase ends instead,
   with ``stalled`` set and the iterative result in the record.

More than 4,096 erased variables sets ``cap_erasures`` and the phase runs
without inactivation. The check state is read, modified and written once an
edge at one edge every two cycles, with forwarding of the check state between
consecutive edges. ``o_sum`` gives the counts at ``o_done``.

8.3 Data-phase ports
--------------------

During the data phase ``pen_sched`` reads the record and the variable state
through ``i_rec_req`` and ``i_var_req``. Responses come in request order with
no backpressure, and a requester keeps at most four requests outstanding.
``o_rec_rsp_ecc`` and ``o_var_rsp_ecc`` mark an uncorrectable word.

8.4 Failed segments
-------------------

``i_crc_fail_valid`` sets the bit of segment ``i_crc_fail_seg`` in the
failed-segment store. It comes from ``pen_xeng`` during the data phase, while
``pen_peel`` is idle, at most once a cycle and without backpressure. An intake
with ``i_job.crc_erase`` clear writes zero to the bit of every segment of the
job, so no bit of an earlier job is ever read. An intake with
``i_job.crc_erase`` set reads the bits in index order, up to four ahead of the
variable walk. The bits of all earlier attempts of the job are therefore
seen, and an uncorrectable word fails the phase with ECC_ERROR.

9 Inactivation, dense elimination and RS inversion
==================================================

These units are specified here so that the units around them keep their
boundaries. They are not yet present in ``pen_top``.

``pen_inact`` keeps one 128-bit coefficient vector per erased ordinal (4,096
words). ``pen_peel`` sends it ``(ordinal, j)`` on each inactivation, and for
each resolution the ordinal of the resolved variable followed by the ordinals
of the other erased, non-zero-vector variables of its check, from a row scan
on the row port. At the end of peeling it sends each leftover check's erased
ordinals, and it forwards the XOR of their vectors to ``pen_dense`` as one
row. ``pen_dense`` keeps up to 128 pivot rows with a 128-bit transform each
in reduced row echelon form and returns the rank, the pivot columns and, for
each pivot, the set of leftover rows summing to it. ``pen_inact`` then tests
each non-zero vector against the echelon rows and clears the resolved bit of
every variable it does not determine.

``pen_gfinv`` takes the erased positions of an RS job, runs Gauss-Jordan over
GF(2^8) on the erased columns of the coefficient table, pivoting over all
n − k rows, and builds the recovery matrix ``M = V⁻¹ H_{R,K}`` column by
column with 32 multipliers, four coefficients a word. ``pen_sched`` reads it
to fill the coefficient fields of RS operations.

10 Data-phase program (pen_sched)
=================================

10.1 Operations
---------------

``pen_sched`` sends ``xop_t`` operations to ``pen_xeng``. The kinds are listed
below.

==========  =================================================================
Kind        Action
==========  =================================================================
FETCH       read ``beats`` beats at ``addr`` and apply them to ``grp``
SLOT        read ``beats`` words of slot ``src_slot`` and apply them to ``grp``
STORE       write ``beats`` words of slot ``src_slot`` to ``addr``
COPY        copy ``beats`` beats from ``addr`` to ``dest``, with a trailer beat
            when the job has TRAILERS
BITMAP      write the beat ``imm`` to ``addr``
END         end of the phase
==========  =================================================================

Applying a beat to a group updates, for each lane l with ``grp.valid[l]``,
word b of slot ``grp.slot[l]`` to ``coef[l] · beat``, plus the old word
unless ``grp.load[l]``, over GF(2^8) bytewise with polynomial 0x11D. Binary
programs use coefficient 1, and coefficient 0 with ``load`` clears a slot. The
slots of one group lie in different banks (slot mod 4). ``chain`` on a FETCH
or SLOT says that the next operation is another group for the same source;
``pen_xeng`` then reads the source once and applies each beat to every group
of the chain before the next beat. A chained group is a further operation of
the same kind, whose source fields are those of the head of the chain.

A FETCH with ``crc`` reads a received segment under TRAILERS. If it is the
first read of segment ``seg`` in stripe ``stripe`` of the attempt, the beats
advance the segment's CRC state, and on ``last_stripe`` the trailer beat that
follows the payload is read too and compared. A mismatch marks the segment as
failed. Stripes of a segment are first read in increasing order.

10.2 Binary data phase
----------------------

A stripe is 256 bytes, so a segment of T bytes has ``S = ceil(T / 256)``
stripes, the last of ``T / 16 − 16 (S − 1)`` beats. A variable is written
when it is erased, resolved, and either a source segment or a parity segment
under ENCODE or RESTORE_PARITY. The home of an erased variable v is scratch
slot ``ordinal(v)`` with TRAILERS. Without TRAILERS it
is v's own segment when v is written (an erased source segment, or an erased
parity segment under ENCODE or RESTORE_PARITY), and scratch slot
``ordinal(v)`` otherwise. For each stripe s, the program walks the record.
Entry i = (v, c) uses symbol slot ``i mod 64``. For every other variable u in
the row list of c, in list order:

* u received: FETCH stripe s of segment u;
* u resolved at entry p with ``0 < i − p < 64``: SLOT from slot ``p mod 64``,
  which still holds it;
* u resolved earlier otherwise: FETCH stripe s of u's home;
* u inactive: nothing in this pass.

The first operation loads the slot and later ones accumulate. A check with no
other variable clears the slot with a SLOT from the target itself with
coefficient 0 and ``load``. A STORE then writes the slot to stripe s of
v's home. An END closes the phase. Inactive variables and pass 2 join this
walk with ``pen_inact``.

10.3 Commit and bitmap
----------------------

The commit phase copies, for every written variable in record order, scratch
slot ``ordinal(v)`` to segment v with a trailer, then ends. The bitmap phase
reads the variable state of all n variables in index order, writes
``ceil(k / 128)`` BITMAP beats and ends. It counts recovered, restored and
unrecovered segments and sets ``incomplete`` when a segment the job should
write was not determined. These counts in ``o_res`` are valid after the bitmap
phase only. With ``i_unknown`` no variable state is read, all k bits are set
and ``incomplete`` is set.

11 Symbol engine (pen_xeng)
===========================

11.1 Datapath
-------------

The symbol buffer is four banks of 256 words of 128 bits, one per lane, each
read and written every cycle. Slot s is words ``16 (s div 4)`` to
``16 (s div 4) + 15`` of bank ``s mod 4``. Operations execute in program
order at the lanes, and a slot read sees every earlier update of the slot.
Reads are issued ahead of execution, up to 16 in flight, so a FETCH costs one
cycle a beat and a group. A SLOT whose source shares a bank with a target
takes two cycles a beat.

11.2 CRC
--------

The CRC state RAM holds, per segment, the CRC register, the next stripe to be
read and the epoch of the attempt that wrote it (49 bits). The epoch advances
at every END, and a clear pass runs after reset and whenever the epoch wraps,
so no state from an earlier attempt is ever used. A 128-bit parallel CRC step
advances it one beat a cycle. A mismatch pulses ``o_crc_fail_valid`` for one
cycle with the segment in ``o_crc_fail_seg``, and ``pen_peel`` records it for
the next structure phase. A commit copy computes the CRC of its payload on the
way through and writes the trailer beat after it.

11.3 Writes and fence
---------------------

A STORE or COPY gathers each burst of up to 64 beats on chip, with its SEC-DED
checked, before presenting the write command, and re-checks each beat as it
is sent. An uncorrectable beat found while sending completes the burst with
zero strobes and fails the job with ECC_ERROR. Every read or write address
range is compared with every earlier STORE and COPY target from the moment the
operation is accepted until its write response, and waits while they overlap.

11.4 Errors
-----------

A beat with ``bus_error`` or ``ecc_error`` poisons every slot it is applied
to. A poisoned slot is never stored. After the first error ``pen_xeng``
issues no further request of the phase, drains its reads, and at END reports
the error in ``o_res`` with ``o_done``. ``o_done`` follows END once every
read has returned and every write has its response.

12 RAMs
=======

The RAMs at full capacity are listed below, before check bits.

=========================  ============  ==================  ===============
RAM                        Unit          Words × bits        Ports
=========================  ============  ==================  ===============
edge pool, column order    pen_codemem   65,536 × 16         1
edge pool, row order       pen_codemem   65,536 × 16         1
pointer pool               pen_codemem   32,768 × 17         1
variable state             pen_peel      16,384 × 32         1
check state                pen_peel      16,384 × 29         1
ripple queue and record    pen_peel      16,384 × 28         1
failed segments            pen_peel      16,384 × 1          1
coefficient vectors        pen_inact     4,096 × 128         1
pivot rows and transform   pen_dense     128 × 256           1
recovery matrix            pen_gfinv     2,040 × 32          1 read, 1 write
symbol buffer              pen_xeng      4 × 256 × 128       1 read, 1 write
CRC state                  pen_xeng      16,384 × 49         1
reorder buffer             pen_axi       256 × 129           1 read, 1 write
=========================  ============  ==================  ===============
