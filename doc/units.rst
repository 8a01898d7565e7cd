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
with full-size defaults. A build with smaller capacities takes only profiles
within them, and others are forbidden input for it.

===========  ================================================================
Unit         Function
===========  ================================================================
pen_regs     APB4 slave, registers, interrupt, statistics
pen_jobq     descriptor fetch, 8 contexts, dispatch, phases, records
pen_axi      AXI4 master for five read and three write requesters
pen_codemem  profile loader, edge and pointer pools, list lookups
pen_peel     binary structure phase, record, variable state
pen_inact    coefficient vectors over the inactive variables
pen_dense    GF(2) Gauss-Jordan over the leftover rows
pen_gfinv    RS structure phase and recovery matrix
pen_sched    data-phase program of symbol operations
pen_xeng     symbol engine: MAC lanes, symbol buffer, CRC, address fence
pen_edac     SEC-DED codec, RAM wrappers, scrubber
pen_state    state images of type-II hybrid ARQ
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
The value is stable within each phase. Between attempts only ``attempt`` and
``crc_erase`` change. A start input is a one-cycle pulse, and the unit answers
with a one-cycle ``done`` pulse. Its result output is valid from ``done`` until
the next start.

2.3 Reset
---------

Every control register is reset synchronously by ``i_rst_n``. A unit does not
assert ``valid`` or accept a transfer in a cycle in which ``i_rst_n`` is low,
and it never reads a RAM word it has not written in the current job, except
through a rule that makes the value irrelevant.

2.4 FIFOs
---------

Every small queue is a ``pen_fifo`` (parameters ``WIDTH`` and ``DEPTH``, any
depth from 1). It has ``i_flush``, ``i_push``, ``i_data`` and ``i_pop`` in,
and ``o_valid``, ``o_data``, ``o_empty``, ``o_full`` and ``o_free`` (free
entries) out. ``o_data`` is the head entry and is valid while ``o_valid`` is
high. A push into a full FIFO is allowed only with a pop in the same cycle.

2.5 Abort
---------

``pen_jobq`` raises ``o_abort`` while an ABORT whose target is the running
coding job is being served, from the cycle the ABORT is fetched until the
target's current phase reports ``done``. It is never raised during the bitmap
phase. The same stop is used when the scrubber invalidates the slot of the
running job. ``pen_top`` carries it on the net ``datapath_abort`` to the
``i_abort`` inputs of ``pen_peel``, ``pen_sched``, ``pen_gfinv`` and
``pen_xeng``. Because ``o_abort`` stays high until the phase's ``done``, a
unit that answers early must ignore it until its next ``i_start`` or first
operation. A unit that sees ``i_abort`` while running issues no further request,
lets every request it has issued complete, discards read data, and then
answers with its ``done`` pulse as it would after an error, with no error
flag. A unit that is idle ignores it. ``pen_sched`` ends its program with an
END at the next operation boundary, so that ``pen_xeng`` drains and answers
``done``, and ``pen_sched`` answers ``done`` after it. A FETCH or SLOT chain
that the program has begun is finished before the END, on this and on every
other stop, because ``pen_xeng`` would take an END inside a chain as one of
its groups.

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
would read as uncorrectable. A slot is invalid for the whole of its load, so
the valid bit alone decides. It has the lowest priority on each of the three
RAMs, below the lookups, the table port and the loader, and keeps one access
in flight. A read is issued once ``SCRUB_INTERVAL`` cycles have passed since
the previous read and the RAM is free. A corrected word is written back with
new check bits. The write-back is dropped when a loader write to the same
word was granted after the read, or the slot is no longer valid. An
uncorrectable word in a slot that is still valid pulses ``o_slot_lost`` for
the slot, which clears its valid bit and makes ``pen_jobq`` stop the running
coding job on it with ECC_ERROR. The events of the scrubber's reads are
counted in the ``ECC_CODEMEM`` source.

The cursor steps over slots, pools and offsets one step a cycle. A pool that
is empty for the slot's kind (row and pointer pools of an RS slot) or a slot
that is not valid is passed over in one cycle.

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
cycle when a ring base or size register is written. ``o_irq`` is a register
gated with ``i_rst_n``, like ``o_pready``, and is low in every reset cycle.
STAT_LOCATED
adds ``i_jq_evt.located`` of every record, and STAT_OUT_ERRORS_DETECTED
(0x0CC) counts the outcome 0x0B. JOB_STATUS (0x070) is read straight from
the ``job_*`` fields of ``i_jq_stat``, which ``pen_jobq`` drives from
registers, so a read returns the state of its access cycle.
STAT_OUT_BAD_STATE (0x0D0) counts the
outcome 0x0C, so the outcome counters run to 13. STAT_RESUME (0x0F0) adds
``i_jq_evt.resume`` and STAT_KEPT (0x0F4) ``i_jq_evt.kept``, and both are
cleared by any write as the other WC counters are.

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
when its executor is free and its profile hazard is clear. A DECODE, ENCODE or
RESUME goes to the coding datapath, a LOAD_PROFILE to the loader, and an ABORT
acts at once. A job found bad at fetch, or whose profile is invalid at
dispatch, completes without running.

``o_slot_busy[s]`` is set while any context holds a queued or running job on
slot s that was posted before the running load. The loader uses it to
reserve the ranges of other slots.

5.3 Phases of a coding job
--------------------------

A coding job runs the phases below. ``o_sched_start`` carries the phase in
``o_sched_phase``. ``o_sched_failed`` and ``o_sched_unknown`` qualify the
bitmap phase and its check pass.

#. Structure phase: ``o_peel_start``, wait for ``i_peel_done``. A binary job
   runs peeling, inactivation and dense elimination. An RS job runs the
   erasure intake there (section 8.6) and then, when a segment is erased,
   ``o_gfinv_start`` and waits for ``i_gfinv_done``. A bus or ECC error in
   ``i_peel_sum`` or ``i_gfinv_res`` fails the job. No erased variable, or no
   determined one (``resolved`` 0 for a binary job, ``ok`` clear for an RS
   job), skips to step 5. So does a DECODE without RESTORE_PARITY whose
   ``i_peel_sum.erased_source`` is 0, after the binary structure phase and
   before ``pen_gfinv`` for an RS job, which is not started. Its bitmap phase
   then finds nothing to list or count, because only requested segments are
   counted or make ``incomplete``. A CHECK job whose
   ``i_peel_sum.residual`` is not 0 never skips, and goes on to step 2
   (section 5.5). An RS CHECK job always starts ``pen_gfinv``, and goes on
   to step 2 when ``i_gfinv_res.ok`` is set and ``i_gfinv_res.residual`` is
   not 0. With ``ok`` set and no residual check it follows the rules above,
   which skip to step 5 a job with nothing erased or a DECODE without
   RESTORE_PARITY that lost no source segment.
#. Scratch check: a binary job needs ``erased + rank`` scratch slots, and an
   RS job ``erased`` with TRAILERS or CHECK and none otherwise. A job needing more than
   it has ends with SCRATCH_TOO_SMALL and goes to step 5 with ``failed``.
#. Data phase (PH_DATA). An error fails the job. A CRC error starts the next
   attempt at step 1 with ``o_job.attempt`` incremented and
   ``o_job.crc_erase`` set. When the attempt number equals the retry limit,
   the job ends with CRC_ERROR instead. One more structure phase is then run
   with ``o_job.crc_erase`` set, so that the segments that failed are marked
   erased, and step 5 follows with ``failed``. This last structure phase is not
   counted in ``attempts``, and a bus or ECC error in it fails the job with
   ``unknown``.
#. Commit phase (PH_COMMIT), only with TRAILERS or CHECK.
#. Bitmap phase, then the record. A failed or aborted job runs the writing
   pass (PH_BITMAP) at once, with ``failed`` set, or ``unknown`` when the
   erasure set is not known (erasure bitmap unreadable, structure phase
   failed or aborted). With ``failed`` and not ``unknown`` the pass also
   lists the segments of the failed-segment store of ``pen_peel`` (section
   8.4), which holds every segment that failed its CRC or was located in an
   attempt of the job. A segment that failed in a data phase that then ended
   stopped or with an error is not erased in the variable state of that
   attempt, and it reaches the bitmap this way, with no further phase. Any
   other job runs the check pass (PH_BITMAP_CHECK) first, which walks the
   variable state as the writing pass does and writes nothing. An ECC error
   in the check pass fails the job with ECC_ERROR, and the writing pass
   follows with ``failed``. It sets the bit of every erased
   source and of every source whose variable state word cannot be read. The
   unreadable word is read, and its event counted, once in each pass. The
   writing pass is never repeated. An ECC or bus error in a writing pass run
   without ``failed`` gives ECC_ERROR or BUS_ERROR, and recovered and
   restored 0, with the bitmap as written.

An ABORT of the running job raises ``o_abort`` (section 2.5) until the phase
in progress answers ``done``. The job then skips to step 5 with ``failed``,
and with ``unknown`` when the phase was a structure phase, and completes with
ABORTED. Segments already committed keep their correct values. A slot lost
to the scrubber (``i_slot_lost``) stops the job in the same way, and it
completes with ECC_ERROR. A stop is taken in any state but the bitmap phase
with its check pass, and the first one decides the outcome.

An ABORT of the running load holds ``o_load_abort`` until the loader answers
``done``. The loader stops issuing image reads and RAM writes, drains the
reads it has issued, and answers with ABORTED. The slot stays invalid.

5.4 Records
-----------

Records are written on write port 1 as described in the interface
specification: bitmap responses first, then beat 0, its response, beat 1, its
response, then CQ_HEAD moves and ``o_evt.done`` pulses. A record write error
halts the engine.

The cycle count of the record is kept in two 16-bit halves with a registered
carry, and the upper half takes the carry one cycle after the lower half
wraps. The value captured for the record adds the pending carry, so it is
exact in every cycle.

5.5 CHECK jobs
--------------

A CHECK job follows the steps above with the changes below. ``o_job.flags.check``
is set for the whole job, and ``o_job.crc_erase`` is set on every attempt
after the first, whatever caused it.

* After a data phase without ``crc_error`` and with
  ``i_sched_res.check_error``, the job ends with ERRORS_DETECTED when the
  attempt number equals the retry limit, and goes to step 5 with ``failed``.
  So does an RS job whose ``residual`` is 2 or less. Otherwise it runs a
  location phase. A binary job pulses ``o_peel_locate``, and ``i_peel_done``
  answers with ``i_peel_loc``. An RS job pulses ``o_gfinv_locate``, and
  ``i_gfinv_done`` answers with ``i_gfinv_loc``. An ECC error fails the job
  with ECC_ERROR and ``failed``. ``LOC_ONE`` adds one to the located count,
  keeps ``seg`` as the last located segment and starts the next attempt at
  step 1 (``pen_peel`` or ``pen_gfinv`` has marked the segment in the
  failed-segment store). ``LOC_NONE`` and ``LOC_MANY`` end the job with
  ERRORS_DETECTED and ``failed``.
* A data phase with ``crc_error`` is handled as before, whether or not
  ``check_error`` is also set.
* The record carries the located count, the last located segment and the
  ``residual`` count of the structure phase of the last attempt, which is
  ``i_gfinv_res.residual`` for an RS job. The extra
  structure phase after a CRC_ERROR does not change it. ``o_evt.located``
  carries the located count to ``pen_regs``.
* An ABORT or a lost slot during the location phase stops it like any other
  phase, and the bitmap phase follows with ``failed``, because the erasure set
  is known. A location that answers ``LOC_ONE`` in the cycle of the stop has
  marked its segment, so the located count and the last located segment take
  it, and the bitmap lists it. ``located`` can then equal ``attempts``.

The ports below are added to ``pen_jobq`` for RS location.

=================  ====  ============  ==========================================
Port               Dir   Type          Function
=================  ====  ============  ==========================================
o_gfinv_locate     out   logic         start of an RS location phase
i_gfinv_loc        in    loc_res_t     its result, with ``i_gfinv_done``
=================  ====  ============  ==========================================

5.6 Running job status
----------------------

``o_stat`` carries the running coding job to JOB_STATUS in four fields:
``job_valid``, ``job_seq``, ``job_phase`` (type ``job_phase_e``) and
``job_attempt``. ``job_valid`` is ``coding_hold_r``, which is set by the
dispatch that starts ``pen_jobq_exec`` and cleared by the record write of
the job or by the discard after a halt. While it is set, ``job_seq`` and
``job_attempt`` are ``o_job.seq`` and ``o_job.attempt``, and ``job_phase``
is ``o_phase`` of ``pen_jobq_exec`` while it is busy and RECORD once it is
idle. While it is clear, every field is zero. The states of
``pen_jobq_exec`` map to the phase codes as listed below.

===============  ============
State            Phase
===============  ============
EX_IDLE          NONE
EX_PEEL          STRUCTURE
EX_GFINV         INVERSION
EX_CHECK         SCRATCH
EX_DATA          DATA
EX_LOCATE        LOCATION
EX_MARK          MARK
EX_COMMIT        COMMIT
EX_BITMAP_CHECK  BITMAP_CHECK
EX_BITMAP        BITMAP
EX_CLEAR         STATE_CLEAR
EX_LOAD          STATE_LOAD
EX_SAVE          STATE_SAVE
===============  ============

The codes are ordered so that every transition of ``pen_jobq_exec`` within
an attempt raises the phase, and only the transitions from EX_DATA and
EX_LOCATE back to EX_PEEL, which raise ``o_job.attempt``, lower it. The
three state codes (0xB to 0xD) are outside that order: EX_CLEAR and EX_LOAD
precede a structure phase, EX_LOAD also precedes EX_MARK, and EX_SAVE
follows EX_BITMAP.
``pen_top`` asserts that the erasure bitmap port is used only in STRUCTURE
and MARK, the data read port only in DATA and COMMIT and the data write port
only in DATA, COMMIT and BITMAP, requests and responses alike.

5.7 RESUME and KEEP
-------------------

The descriptor fetch takes KEEP from bit 4 of the flags word, and from beat 3
the state-in address ``{data[55:48], data[95:64]}`` and the state-out address
``{data[63:56], data[127:96]}``, into ``desc_t.state_in`` and
``desc_t.state_out``. The fetch checks of interface section 5 then include
opcode 5, the flag combinations, the two alignments and the zero slot count.
``prof_info_t`` gains ``identity``, which ``pen_jobq`` captures for the job at
dispatch and drives on ``o_state_identity`` for the whole job.

A RESUME is dispatched to the coding datapath as a DECODE is, with the same
profile hazards. After the profile check, the overlap checks of interface
section 5 run in the dispatch path: the products ``n * stride`` and
``slots * stride`` are formed from registered partial products, and the 22
range compares of the eleven area pairs are registered before they are
combined, so the checks take four cycles. The pairs with state-in count only
for a RESUME and those with state-out only with KEEP. A failure completes the
job with BAD_DESCRIPTOR without running, as a fetch check does.

The checks are made by ``pen_jobq_overlap`` on the context at the head of
dispatch. Its stages run on that context every cycle, and a count of the
cycles for which it has stayed at the head, queued and clear of a running load
of its slot, marks the result valid once it reaches four. Each product is
formed from four registered partial products of the halves of the factor
and the stride, summed with the base by carry-save rows. The checks of a job
therefore run while the coding job before it holds the datapath, and add no
cycle to its dispatch unless the datapath is free sooner.

A RESUME runs the phases of section 5.3 with a state load before every
structure phase, the last one after a CRC_ERROR included.

#. State load: ``o_state_load``, wait for ``i_state_done``. ``bad`` in
   ``i_state_res`` ends the job with BAD_STATE, and a bus or ECC error with
   BUS_ERROR or ECC_ERROR. Each goes to step 5 with ``unknown``.
   ``i_state_info`` then holds the kind and counts of the image for the rest
   of the job. After the load of the first attempt, an ELIM image with
   ``open_count`` not 0 and a descriptor with fewer than
   ``1 + 2 * i_state_info.erased`` scratch slots end the job with
   BAD_DESCRIPTOR, and the record follows without a bitmap phase. The load
   that follows a CRC_ERROR keeps that outcome: ``bad``, a bus error or an
   ECC error there goes to step 5 with ``unknown`` and CRC_ERROR.
#. Structure phase as for a DECODE. ``pen_peel`` runs the RESUME intake of
   section 8.11 and reports ``i_resume_sum`` with ``i_peel_done``. For an
   ERASURES image on an RS profile, ``pen_gfinv`` follows as for a DECODE.
#. Scratch check with the counts of interface section 11.6.
#. Data phase, commit and bitmap phase as for a DECODE. A RESUME from an ELIM
   image runs its data phase exactly when ``new_pivots`` is not 0, whatever
   the rules of section 5.3 say. A CRC error starts the next attempt at the
   state load.
#. Image write, only with KEEP and an outcome still COMPLETE or PARTIAL after
   the bitmap phase: ``o_state_save`` with ``o_state_save_cmd``, wait for
   ``i_state_done``. A bus or ECC error gives BUS_ERROR or ECC_ERROR with
   recovered and restored 0 and the bitmap as written, as an error of the
   writing pass does. ``kept`` is set otherwise.

A DECODE with KEEP first clears the generation word: ``o_state_clear``,
then a wait for ``i_state_done``, before the structure phase of its first
attempt. A bus error ends the job with BUS_ERROR and goes to step 5 with
``unknown``, and an ABORT stops the clear as it stops a load. The data phase,
which makes the first scratch write, therefore always follows the response
of the clear. A DECODE with KEEP runs step 5 as well, and a binary one
without a capacity flag runs its data phase also when ``erased`` exceeds
``resolved`` in ``i_peel_sum``, which is when its open set is not empty. A
RESUME from an ERASURES image follows these rules and the slot counts of a
DECODE with KEEP whether or not it has KEEP, except that it never clears the
generation word, and it runs step 5 only with KEEP.

The save command carries the kind of the new image (ELIM for a binary job
with neither capacity flag), the erased count and the inactivations, taken
from ``i_peel_sum`` for a DECODE and a RESUME from an ERASURES image, and
from ``i_state_info`` for a RESUME from an ELIM image. It also carries the
kind of state-in as ``source``, ``STATE_NONE`` for a DECODE, and
``pen_state`` chooses its slot and free-column rules by it (section 14.3).
The three start pulses, the save command, the identity, the kind of the
image loaded last and the slot counts of interface section 11.6 are kept in
``pen_jobq_keep``, beside the phase sequencer ``pen_jobq_exec``.

``o_abort`` is never raised in step 5, because the job is then in its bitmap
phase or after it and counts as completed. An ABORT during the state load
stops it as any phase is stopped, with ``unknown``.

For a RESUME from an ELIM image the record takes ``new_pivots``, ``used``
and ``determined`` from ``i_resume_sum`` when it is COMPLETE or PARTIAL,
``inactivations`` from ``i_state_info``, and ``rank`` as
``i_state_info.inactivations − i_state_info.free_count + new_pivots``. For a
RESUME from an ERASURES image only ``used`` is taken. ``o_evt`` gains
``resume`` and ``kept`` for the statistics.

The ports below are added to ``pen_jobq``.

==================  ====  ================  ==================================
Port                Dir   Type              Function
==================  ====  ================  ==================================
o_state_clear       out   logic             start of a generation clear
o_state_load        out   logic             start of a state load
o_state_save        out   logic             start of an image write
o_state_save_cmd    out   state_save_cmd_t  kind, erased count and
                                            inactivations of the image,
                                            kind of state-in
o_state_identity    out   [IDENT_W-1:0]     identity of the slot at dispatch
i_state_done        in    logic             answer to any start
i_state_res         in    state_res_t       its result
i_state_info        in    state_info_t      fields of the image loaded last
i_resume_sum        in    resume_sum_t      RESUME result of ``pen_peel``,
                                            with ``i_peel_done``
==================  ====  ================  ==================================

6 AXI master (pen_axi)
======================

6.1 Requester ports
-------------------

Read ports 0 to 3 serve the descriptor fetch, the loader, the erasure bitmap
and the data path. A read command names a 16-byte-aligned address and a
number of beats (1 to 4,097). ``pen_axi`` splits it into bursts of at most 16
beats that do not cross 4 KiB and returns the beats on the port's own
``o_rd_rsp`` in address order with ``last`` on the final beat. Each beat carries ``bus_error`` for an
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
handshake ahead of its first data beat. ``o_idle`` is high when nothing
is outstanding or buffered. ``o_bus_err_cnt`` counts error responses seen in
the cycle (a read burst counts once).

6.3 Response independence
-------------------------

Each read requester has its own response port (``o_rd_rsp[p]`` with
``o_rd_rsp_valid[p]``) fed by its own four-beat queue, a ``pen_fifo``. A beat
is read from the reorder buffer only when its requester's queue has room for
it and for every beat of that requester already read and not yet taken. A
requester may therefore hold ``rd_rsp_ready`` low for any time. Its own beats
wait in the reorder buffer, and the other requesters keep receiving theirs at
the rate the bus delivers them.

The descriptor fetch, the loader and the bitmap reader each hold at most
``RD_SIDE_IDS`` (4) read IDs at a time, counting every ID from its grant to
the delivery of its last beat. The data path has no such limit. A stalled
side requester thus keeps at most four IDs, and the data path always has at
least four (twelve beside one stalled requester), which at a latency of 150
cycles still sustains one beat a cycle.

6.4 State requester
-------------------

``pen_state`` has read port 4 and write port 2, so ``RD_PORTS`` becomes 5
(``RDP_STATE``) and ``WR_PORTS`` becomes 3 (``WRP_STATE``). Read port 4 is a
side requester with at most ``RD_SIDE_IDS`` IDs and its own four-beat
response queue, as section 6.3 describes, and it takes its turn in the
round-robin grant of free IDs. The write arbiter grants the three write
ports round-robin among those presenting a command, and the beats of a
granted command follow without a gap. Write responses keep the rules of
section 6.1: in command order on each port, at most one a cycle across the
ports. The state load and save, the erasure bitmap reads and the data path
belong to phases of the coding job that never overlap, so the state requester
holds no ID while the data path runs. The data path then keeps twelve IDs
beside one stalled side requester, as before, which sustains one beat a cycle
at a latency of 150 cycles. When the descriptor fetch and the loader stall at
the same time it keeps eight, which sustains about 0.77 beat a cycle at that
latency (eight bursts of 16 beats a round trip of about 166 cycles).

7 Profile memory (pen_codemem)
==============================

``pen_codemem`` holds the column-order edge RAM (check indices), the
row-order edge RAM (variable indices), both 65,536 words of 16 bits, and the
pointer RAM of 32,768 words of 17 bits, each single-port. The loader reads an
image on read port 1, validates it as the interface specification states and
writes both orders. Pointers are stored relative to the profile's edge base.
With edge offset P and pointer offset Q, column entry j is at word P + j of
the column-order RAM and row entry j at word P + j of the row-order RAM.
Column pointer v is at pointer word Q + v and row pointer c at Q + n + 1 + c.

A lookup port takes a request ``{slot, index}`` and returns the list of
variable ``index`` (column port) or check ``index`` (row port) as a stream of
``lk_rsp_t`` with ``last`` on its final entry, or a single entry with
``empty`` for an empty list. A list with an uncorrectable word still ends
with ``last`` (or ``empty``). Lists are returned in request order. After the
pointer reads, a port gives one entry a cycle, and a new request may be taken
while the previous list is being returned. Lookups have priority over loader
writes. ``o_prof`` gives each slot's shape and validity. The row port keeps
the base of each slot's row pointers (Q + n + 1) in a register that is
written with the slot's shape, so a slot must not be looked up between the
write of its shape and the end of its load. The profile hazards of
``pen_jobq`` give that order, and the assertion ``a_row_base_held`` checks
it.

The ports below connect ``pen_codemem`` to the job queue and the register
file for aborts and scrubbing.

==================  ====  ================  ==================================
Port                Dir   Type              Function
==================  ====  ================  ==================================
i_load_abort        in    logic             ``o_load_abort`` of ``pen_jobq``
i_scrub_interval    in    [23:0]            ``SCRUB_INTERVAL``
o_slot_lost         out   [PROFILES-1:0]    slot invalidated by the scrubber,
                                            one-cycle pulse
==================  ====  ================  ==================================

A table port serves ``pen_gfinv``. A request ``tab_req_t {slot, offset}``
reads the column-order edge RAM at the slot's edge base plus ``offset`` and
returns the word and its ``ecc_error`` bit in request order, one a cycle,
without backpressure. It shares the priority of the lookups.

An uncorrectable word returned to a job clears the valid bit of the slot it
was read for, whether it is a pointer or entry of a lookup or a table word.
The slot of each read is carried along its pipeline for this. The clear passes
through one register, and ``o_prof`` shows the slot invalid two cycles after
the word leaves the RAM. The job that read the word fails through its
``ecc_error`` bit. No other coding job can be running on the slot, and only
the scrubber pulses ``o_slot_lost``. An uncorrectable pointer word read back
by the loader fails the load with ECC_ERROR and leaves the slot invalid.

The loader keeps the profile identity of interface section 11.10. Every beat
that it takes on read port 1, header and body, passes one 128-bit CRC step
(``pen_xeng_crc128``) into a register preset to 0xFFFFFFFF at the start of
the load. The beat is registered before the step, so the CRC network is fed
from flops and adds nothing to the paths of the body parse. Beats arrive in
address order, so the register ends with the CRC of the image. A load that completes with COMPLETE writes it as
``o_prof[s].identity`` with the slot's other fields. An aborted or failed
load leaves the slot invalid, and its identity is not used.

8 Binary structure phase (pen_peel)
===================================

8.1 State
---------

``pen_peel`` owns five RAMs: variable state (``vstate_t``, one word a
segment), check state (``chk_state_t``, one word a check, in two banks), the
ripple queue and record (``rec_t``, one word an entry), the failed-segment
store (one bit a segment) and the check labels of location (one word a
segment). The record holds entries ``(v, c)`` in the order
variables were resolved. The queue and record sit in ``pen_peel_queue``, the
check state in ``pen_peel_chk`` and the variable state in ``pen_peel_var``.
The intake and the failed-segment store are in ``pen_peel_intake``, the column
lookups in ``pen_peel_lookup``, the inactivation cursor in ``pen_peel_cursor``
and the elimination steps of section 8.3 in ``pen_peel_elim``. The residual
steps of section 8.8 are in ``pen_peel_resid``. The location phase of section
8.9 is in ``pen_peel_locate``, with the label pipeline in ``pen_peel_label``
and the check label RAM in ``pen_peel_lram``.

Each RAM is a ``pen_ecc_sp`` (section 3). A stored word holds the data bits
listed below at the same positions, and the ``secded_bits(WIDTH)`` check bits
above them. The words and their addresses are listed below, at full size.

================  ===========================  =====  =====  ==============
RAM               Word of                      Data   Check  Words
================  ===========================  =====  =====  ==============
variable state    segment v at word v          32     7      16,384
check state       check c at word c div 2 of   30     7      2 × 8,192
                  bank c mod 2
queue and record  queue or record entry i at   28     7      16,384
                  word i
failed segments   segment v at word v          1      3      16,384
check labels      segment v at word v          32     7      16,384
================  ===========================  =====  =====  ==============

The bits of the variable state word are listed below. At the end of the phase
``resolved`` means determined, for inactive variables too.

=======  ==========  ===========================================================
Bits     Field       Meaning
=======  ==========  ===========================================================
31       erased      the segment is erased in this attempt
30       resolved    the variable is determined by the received segments
29       inactive    the variable was inactivated
28       zero_vec    resolved before the first inactivation, or inactive and
                     free; its coefficient vector is zero and is never read
27:14    ordinal     rank of the variable among the erased ones, in index order
13:0     rec_index   record entry that resolved it
=======  ==========  ===========================================================

The bits of the check state word are listed below.

=======  ==========  ===========================================================
Bits     Field       Meaning
=======  ==========  ===========================================================
29:15    count       erased variables of the check that are neither resolved
                     nor inactive, counting the variable the check resolved
14:1     sum         XOR of the indices of the variables that ``count`` counts
0        touched     the check has an erased variable
=======  ==========  ===========================================================

A check that resolves a variable is never decremented for that variable,
because the lookup takes the entry of the resolving check from the
variable's column list without an edge. The check therefore keeps a count of
one and the index of its variable in ``sum`` for the rest of the phase, and
this marks it as a pivot. The leftover pass runs only once every erased
variable is resolved or inactive. A touched check then has a count of one if
it is a pivot and zero otherwise, and the touched checks with a count of zero
are the leftover rows.

A queue entry and a record entry have the same word, listed below. A queue
entry holds a check that reached a count of one and the variable left in it
then. A record entry holds a resolved variable and the check that resolved
it.

=======  ==========  ===========================================================
Bits     Field       Meaning
=======  ==========  ===========================================================
27:14    var_index   variable
13:0     chk_index   check
=======  ==========  ===========================================================

Queue entries take words 0, 1, 2 and on in push order, and record entries
take words 0, 1, 2 and on in resolution order. Every check is queued at most
once, so the queue never wraps. A record entry is written only after the pop
that produced it, so it lands on a word whose queue entry has already been
read. A push that finds the queue empty during peeling goes straight to the pop
FIFO of the variable pipeline and takes its queue word without writing it.

Bit 0 of a failed-segment word is set when segment v failed its CRC in an
attempt of the current job (section 8.5).

8.2 Peeling and inactivation
----------------------------

On ``i_start`` a binary phase runs the steps below.

#. Intake. Every variable's state is written, erased from the erasure bitmap
   (read port 2, DECODE) or from ``v ≥ k`` (ENCODE), with ordinals in index
   order. With ``i_job.crc_erase`` a segment that failed its CRC in an
   earlier attempt is erased too. The erased variables are counted in
   ``o_sum.erased``, and those below k in ``o_sum.erased_source``.
#. Check build. Check states are cleared, and for every erased variable its
   column list adds one to the count, XORs the index into each of its checks
   and sets ``touched``.
#. Initial ripple. Checks with a count of one are queued.
#. Peeling. A popped entry ``(c, v)`` whose variable is neither resolved nor
   inactive resolves ``v``, appends ``(v, c)`` to the record, and decrements
   and XORs ``v`` out of every other check of ``v``, queuing those that reach
   one. Check ``c`` keeps its count of one as a pivot (section 8.1). An entry
   whose variable has been resolved or inactivated since it was queued is
   stale, and its check, which the decrement for that variable takes to
   zero, stays a leftover. ``zero_vec`` of ``v`` is set when nothing has been inactivated
   yet.
#. Inactivation. When the ripple is empty, every pipeline is idle and erased
   variables are neither resolved nor inactive, the one of lowest index is
   inactivated. It takes column ``j``, the count of inactivations so far, its
   state gets ``inactive``, ``pen_inact`` gets ``INACT_UNIT (ordinal, j)`` and
   ``pen_dense`` registers ``(j, v)``. Its whole column list is then
   decremented as for a resolution, and peeling continues. The candidate comes
   from a cursor over the variable state that only moves forward and reads
   one word a cycle. The search costs one read a variable over the whole
   phase, plus at most two reads an inactivation that were issued past the
   candidate and are read again later.

``o_sum.rec_first`` is the record length at the first inactivation (the
record length when there is none). A phase without inactivation ends here
with the iterative result, and ``stalled`` is set when erased variables are
left unresolved. ``stalled`` is also set with ``cap_inact``.

More than 4,096 erased variables sets ``cap_erasures`` and the phase runs
without inactivation. When a 129th inactivation would be needed,
``cap_inact`` is set, the resolved bit of every variable at record entries
``rec_first`` onwards is cleared, and the phase ends with ``rec_len`` equal to
``rec_first``, ``inactivations`` 128 and ``rank`` 0. Both give exactly the
iterative result.

The check state is read, modified and written once an edge. Check c is in
bank c mod 2, and each bank is a single-port RAM with a queue of four edges
in front of it. One edge issues a cycle, from the lowest-numbered bank whose
queue has an edge and which is free. A bank is not free in the cycle after
its own read or in its write-back cycle, so the reads of one bank are at
least two cycles apart. A read then misses at most the write of the bank's
previous op, and that word is forwarded from the bank's last write. Edges to
one check keep their order. An edge may pass an older edge queued for the
other bank, because the updates of different checks commute. An edge whose
bank queue is empty issues straight from the lookup when no queued edge
issues. The two banks together take up to one edge a cycle, so the check
state keeps pace with the column lookups, which give one entry a cycle. The
check clear writes one word of both banks a cycle.

Pushes of both banks can arrive in consecutive cycles, while pops and record
writes use the same single-port queue RAM. The RAM takes one access a cycle:
a record write first, then a push from an 8-entry push FIFO, then a pop read,
which is issued only when both FIFOs are empty and the pop FIFO has room. The
check pipeline issues no edge while fewer than four push FIFO entries are
free, so a push is never lost. Every pop goes through the one variable-state
pipeline, which reads at most every other cycle and never in a write-back
cycle, and the one write a read can miss is forwarded. A second pop of the
same variable therefore sees the first one's resolution and is stale.

8.3 Elimination steps
---------------------

After peeling with at least one inactivation and no capacity flag, the phase
continues with the steps below. Each uses the row port of ``pen_codemem``,
which the data phase uses at other times, and the command stream of
``pen_inact``.

#. Vector pass. For record entries ``rec_first`` to ``rec_len − 1`` in order,
   the row list of check ``c`` is read. Every other variable ``u`` of the row
   that is erased and has ``zero_vec`` clear gives ``INACT_TERM (ordinal(u))``,
   and the entry ends with ``INACT_STORE (ordinal(v))``. Every vector read was
   written earlier in the same pass or by an ``INACT_UNIT``, because ``u`` was
   resolved or inactivated before ``v``.
#. Leftover pass. The check state is read for checks 0 to m − 1 in order.
   A leftover row is a touched check with a count of zero. For every
   leftover row, each erased variable with ``zero_vec`` clear gives
   ``INACT_TERM``, and the row ends with ``INACT_ROW (c)``. The pass issues
   no further row once ``pen_dense`` reports a rank equal to the number of
   inactivations. The rank is registered before it is compared, so one row
   can still be issued in the cycle after full rank is reached. That row
   reduces to zero, changes nothing in ``pen_dense`` and stays residual
   (section 8.8), as do the rows issued before it that were still on their
   way.
#. Sweep, only when the rank is below the number of inactivations, which is
   read once ``i_inact_idle`` shows that every row has been reduced. For record
   entries ``rec_first`` onwards, ``INACT_TEST (ordinal(v), v)`` is sent, and
   the resolved bit of every variable reported not determined is cleared.
#. Inactive variables. For each column j, ``pen_dense`` is asked for its
   result, and the variable's ``resolved`` is set to ``determined`` and its
   ``zero_vec`` to the negation of ``pivot``.

``o_sum.resolved`` counts the erased variables determined at the end. An
uncorrectable word in any RAM of ``pen_peel`` or ``pen_inact`` fails the
phase with ECC_ERROR.

8.4 Data-phase ports
--------------------

During the data phase ``pen_sched`` reads the record and the variable state
through ``i_rec_req`` and ``i_var_req``. Responses come in request order with
no backpressure, and a requester keeps at most four requests outstanding.
``o_rec_rsp_ecc`` and ``o_var_rsp_ecc`` mark an uncorrectable word.

While ``i_var_failed`` is high, a variable state read also reads the bit of
its segment in the failed-segment store (section 8.5) through the store's
probe port, which is free while the unit is idle. The bit returns with the
word, two cycles after the request, and is ORed into ``erased`` of
``o_var_rsp``. An uncorrectable store word sets ``o_var_rsp_ecc`` and is
counted in ``o_ecc_ue``. ``pen_top`` drives ``i_var_failed`` while
``pen_jobq`` has PH_BITMAP in ``o_sched_phase`` with ``o_sched_failed`` set
and ``o_sched_unknown`` clear, which is only in the writing pass of a failed
job whose erasure set is known.

==============  ====  ======  ================================================
Port            Dir   Type    Function
==============  ====  ======  ================================================
i_var_failed    in    logic   failed segments read as erased on ``o_var_rsp``
==============  ====  ======  ================================================

8.5 Failed segments
-------------------

``i_crc_fail_valid`` sets the bit of segment ``i_crc_fail_seg`` in the
failed-segment store. It comes from ``pen_xeng`` during the data phase, or
from ``pen_gfinv`` with the segment located in an RS location phase, while
``pen_peel`` is idle, at most once a cycle and without backpressure.
``pen_top`` joins the two sources by OR, because they are never active at
the same time. An intake
with ``i_job.crc_erase`` clear writes zero to the bit of every segment of the
job, so no bit of an earlier job is ever read. An intake with
``i_job.crc_erase`` set reads the bits in index order, up to four ahead of the
variable walk. The bits of all earlier attempts of the job are therefore
seen, and an uncorrectable word fails the phase with ECC_ERROR. The bits of
the last attempt reach the bitmap of a failed job through ``i_var_failed``
(section 8.4). Every bit that the job reads was written by the job, because
the intake of its first attempt, or for a RESUME its first state load,
completes before any later read.

8.6 RS jobs
-----------

For an RS profile the phase runs the intake only and then ends, with the
erased counts in ``o_sum`` and ``rec_len``, ``rec_first``, ``resolved``,
``inactivations`` and ``rank`` 0. ``pen_gfinv`` follows as a phase of its own
(section 5.3) and reads the variable state through the data-phase port.

8.7 New ports
-------------

The ports below are added to ``pen_peel`` for the steps above.

=====================  ====  ===============  ==================================
Port                   Dir   Type             Function
=====================  ====  ===============  ==================================
i_abort                in    logic            section 2.5
o_row_req_valid        out   logic            row list lookup, shared with
o_row_req              out   lk_req_t         ``pen_sched``
i_row_req_ready        in    logic
i_row_rsp_valid        in    logic
i_row_rsp              in    lk_rsp_t
o_row_rsp_ready        out   logic
o_cmd_valid            out   logic            command stream to ``pen_inact``
o_cmd                  out   inact_cmd_t
i_cmd_ready            in    logic
i_inact_idle           in    logic            ``pen_inact`` and ``pen_dense``
                                              hold no command or row
i_inact_err            in    logic            uncorrectable coefficient word
o_col_valid            out   logic            inactive column registration
o_col                  out   [COL_W-1:0]      to ``pen_dense``
o_col_var              out   [IDX_W-1:0]
i_rank                 in    [INACT_W-1:0]    rank so far, from ``pen_dense``
i_test_valid           in    logic            determinacy test result, no
i_test                 in    dense_test_t     backpressure
o_dq_valid             out   logic            elimination result query, shared
o_dq_index             out   [COL_W-1:0]      with ``pen_sched``
i_dq_rsp_valid         in    logic
i_dq_rsp               in    dense_info_t
=====================  ====  ===============  ==================================

``pen_top`` joins the row port and the query port of ``pen_peel`` and
``pen_sched`` by OR, because only one of them is active at a time. Each drives
its valid and ready outputs low while it is not running. The request fields
are taken from ``pen_sched`` from its start until the next start or location
of ``pen_peel``, and from ``pen_peel`` otherwise. They are not selected by
the valids, because each valid is gated with ``i_rst_n``, and the reset input
would then reach the pointer adder of the row lookup.

8.8 Residual checks
-------------------

A binary structure phase with ``i_job.flags.check`` set ends with the steps
below, after the steps of sections 8.2 and 8.3. They make the count of every
check that is not residual (interface specification, section 10.1) non-zero
and list the residual checks, whose count is then zero.

#. Pivot sources. With at least one inactivation and no capacity flag, the
   check of every pivot source index s below the rank, ``src_check`` of the
   query response of step 4 of section 8.3, is written with count 1, sum 0
   and ``touched`` set.
#. Kept result. With ``cap_inact``, the variable state of variables 0 to
   n − 1 is walked, and every erased variable that is inactive, or lacks
   ``resolved`` or ``zero_vec``, has its column list added to the check
   state once more, as in the check build of section 8.2. With
   ``cap_erasures`` nothing is done, because peeling without inactivation
   leaves a count of zero exactly on the checks whose erased variables are
   all resolved and that resolved none.
#. Residual list. The check state of checks 0 to m − 1 is read in order, and
   every check with a count of zero is written as record word
   ``rec_len + r`` (``chk_index`` c, ``var_index`` 0), r counting from 0.
   ``o_sum.residual`` is the final r. The list always fits, because the
   record entries and the residual checks are at most m together.

The phase reports ``done`` after the last list write. ``pen_sched`` reads the
list through the record port. A job without CHECK runs none of these steps
and reports ``residual`` 0.

8.9 Location
------------

``i_locate`` starts a location phase of the attempt whose structure phase
and data phase have just run. It uses the record, the variable state, the
check labels, the coefficient vectors and the elimination state of that
attempt, which nothing has changed since. It answers with ``o_done`` and the
result ``o_loc`` (type ``loc_res_t``), which holds until the next ``i_start``
or ``i_locate``.

The label λ(c) of the interface specification is computed by
``pen_peel_label``, a five-stage pipeline that takes one check a cycle and
gives its label five cycles later. It computes ``label_step_a``,
``label_step_b`` and ``label_step_c`` of ``pen_pkg``. The first stage
registers the check. Each 32-bit multiply then takes two stages: the first
reduces the shifted copies of x to a sum and a carry word by 3:2
compressors, and the second adds the two words and applies the shift mix
that follows. The users of the pipeline count the labels still on their
way and assume no fixed delay.

The target Λ is cleared by ``i_start``. Every ``i_chk_fail_valid`` of the
data phase XORs the label of ``i_chk_fail_check`` into it. ``pen_xeng``
sends only the failing checks of the first failing stripe (section 13.5).
A failing check can be reported a few cycles before the next ``i_start``
(an attempt that ends with a CRC failure), so ``i_start`` also drops the
labels still in the pipeline. Labels of the location phase are never in
it then.

The label sums are accumulated in the check label RAM, one 32-bit word a
variable, by the steps below. Every update is a read-modify-write
``label[u] ^= value`` of one word, and updates of one word keep their order.

#. Clear. Words 0 to n − 1 are written with zero.
#. Residual checks. For each residual list entry r (record word
   ``rec_len + r``, check c), the row list of c is read and every variable u
   of it gets ``label[u] ^= λ(c)``.
#. Inactive columns, only with inactivations and no capacity flag. For each
   record entry from ``rec_first`` to ``rec_len − 1`` (variable v), and for
   each pivot column j (variable w), ``INACT_LABEL (ordinal, label)`` is sent
   to ``pen_inact`` with the variable's ordinal and label word. ``INACT_LSEND``
   follows, and once ``i_inact_idle`` is high, every pivot source index s
   below the rank is queried, and every variable u of the row list of
   ``src_check`` gets ``label[u] ^= src_label``.
#. Reverse record walk. For record entries ``rec_len − 1`` down to 0
   (variable v, check c), ``label[v]`` is read once every earlier update of
   it has been written, and every other variable u of the row list of c gets
   ``label[u] ^= label[v]``.
#. Compare. The variable state and label of variables 0 to n − 1 are read,
   and every variable that is not erased and whose label equals Λ is a match.
   With Λ zero nothing matches.

Updates of an inactive variable's word after step 3 are allowed, because it
is never read again. The result is ``LOC_NONE``, ``LOC_ONE`` with the segment
in ``seg``, or ``LOC_MANY``. With ``LOC_ONE`` the segment's bit in the
failed-segment store is set before ``o_done``, so the next attempt with
``crc_erase`` erases it. An uncorrectable word in any RAM read by the phase,
or in a row list, sets ``ecc_error`` and ``LOC_NONE``, and no bit is set.
``i_abort`` stops the phase as section 2.5 describes, with ``LOC_NONE`` and
no bit set, unless the segment has already been marked. The phase then
still answers ``LOC_ONE``.

A label word is read and written by a single-port SEC-DED RAM, so an update
takes two cycles. A read of a word whose write is still in the pipeline gets
the newer value forwarded. The phase costs about 2n cycles for the clear and
the compare, plus two cycles an edge of the residual rows, the pivot source
rows and the record rows, plus the wait before each read of step 4.

8.10 CHECK ports
----------------

The ports below are added to ``pen_peel`` for sections 8.8 and 8.9.

=====================  ====  ===============  ==================================
Port                   Dir   Type             Function
=====================  ====  ===============  ==================================
i_locate               in    logic            start of a location phase, from
                                              ``pen_jobq``
o_loc                  out   loc_res_t        location result
i_chk_fail_valid       in    logic            failing residual check of the
i_chk_fail_check       in    [IDX_W-1:0]      data phase, from ``pen_xeng``, no
                                              backpressure
=====================  ====  ===============  ==================================

``o_done`` answers ``i_locate`` as it answers ``i_start``. The check label RAM
reports its SEC-DED events on ``o_ecc_ce`` and ``o_ecc_ue`` with the other
RAMs of the unit.

8.11 RESUME
-----------

Before a RESUME's structure phase, ``pen_state`` writes the variable state of
every segment through the port ``i_vs_wr`` (section 14.2), one word a cycle,
while ``pen_peel`` is idle. A word is registered before it is written, so
``o_vs_wr_ready`` is also low in the cycle of ``i_start`` or ``i_locate``. It
is low in a cycle with ``i_crc_fail_valid`` too, which takes the
failed-segment store first. ``o_var_req_ready`` is low while ``i_vs_wr_valid``
is high and in the cycle after a write is taken. A segment of the invalid set gets ``erased``,
``resolved`` and ``zero_vec``, and any other segment a word of zeros. An open
variable of an ELIM image is then written again with ``erased``,
``ordinal`` its rank in the open set (its vector address in ``pen_inact``),
and ``rec_index`` holding its ``state_slot_t`` (the slot choice and the
ordinal that numbered its work slots). The fields of the variable state
during a RESUME from an ELIM image are listed below.

==========  ================================================================
Field       Meaning
==========  ================================================================
erased      the segment is in X, or is an arrival not yet taken
resolved    determined: set for every invalid segment that is not open, and
            by the sweep for a newly determined one
inactive    clear
zero_vec    the segment has no vector in ``pen_inact``
ordinal     vector address of an open variable
rec_index   ``state_slot_t`` of an open variable
==========  ================================================================

With ``i_job.crc_erase`` clear, every ``i_vs_wr`` write of a state load
also clears the failed-segment word of its segment. The load writes the word
of every segment, so the store is clear when the phase starts, and neither
intake needs a walk of its own to clear it.

A word whose index is n or more comes only from a corrupted image. It is
taken and dropped, and writes neither the variable state nor the
failed-segment store. A corrupted index therefore never reaches a word outside
the job's segments, also in a build whose RAMs hold fewer words than an index
can name, and the image CRC then fails the load.

A phase is a RESUME when ``i_job.opcode`` is RESUME. It is a RESUME from
an ELIM image when ``i_state_info.kind`` is ELIM and the profile is binary,
and from an ERASURES image otherwise. ``i_state_info`` is not used by any
other opcode, because it still holds the image loaded last.

For an ERASURES image the intake reads each variable state word in index
order, beside the arrival bitmap on read port 2 and, with
``i_job.crc_erase``, the failed-segment store. It writes the word as the
DECODE intake does, with ``erased`` set when the word had ``erased`` and the
segment did not arrive, or when it failed its CRC. The read-modify-write
takes two cycles a segment. The structure phase then continues as for a
DECODE from the check build. ``o_resume_sum.used`` counts the segments whose
word had ``erased``, that arrived and did not fail.

For an ELIM image, the phase runs the steps below instead.

#. Columns. Columns 0 to ``i_state_info.inactivations − 1`` are registered
   with ``pen_dense``, variable 0, because every row of the phase has bits
   on the free columns only.
#. Arrival intake. The arrival bitmap is read on read port 2. For each set
   bit below n in index order, the word of that segment is read. A segment
   with ``erased`` that did not fail its CRC in an earlier attempt of the job
   is used: ``erased`` is cleared and ``used`` counted. When it is also open
   (``resolved`` clear), ``INACT_VROW (ordinal, u)`` sends its vector to ``pen_dense`` as a row with check u, and u is
   appended to the arrival list at record word ``arrivals``. On the first
   attempt the state load has already cleared the failed-segment store.
#. Sources. Once ``i_inact_idle`` is high, the rank p is the new pivots.
   Sources 0 to p − 1 are queried for their ``src_check``. The rows entered
   in index order, so the sources are in the same order as the arrival list,
   and each arrival list entry is rewritten with ``chk_index`` its source
   index, or 0x3FFF when its row added no pivot.
#. Sweep. The variable state of segments 0 to n − 1 is read in order. Every
   variable with ``erased`` set and ``resolved`` clear, which is an open
   variable that was not used as an arrival (it did not arrive, or it failed
   its CRC in an earlier attempt), sends ``INACT_TEST (ordinal, v)``. Results
   return in test order. A result with ``touched`` appends v to the touched
   list, which follows the arrival list, with ``chk_index`` 1 when
   ``determined`` is set and 0 otherwise. A result with ``determined`` sets
   ``resolved`` in the word of v and is counted in ``determined``. Every newly
   determined variable is touched, because a vector with no bit on a new pivot
   column is left as it was.

The steps are in ``pen_peel_resume``. Variable state reads issue in even
cycles and writes in odd ones, so the single RAM port never meets both. The
arrival bitmap beat is searched for set bits 16 bits a cycle. The
sources step reads the arrival list back through the record port and merges
it with the source checks, which come in the same order.

The phase reports ``done`` after the last list write, with ``o_resume_sum``
and ``o_sum``. In ``o_sum``, ``erased`` and ``erased_source`` count X,
``resolved`` the variables of X that are determined, ``rank`` is p, and
``rec_len``, ``rec_first``, ``inactivations`` and ``residual`` are 0. The
data-phase ports of section 8.4 then serve ``pen_sched`` and, after the
bitmap phase, ``pen_state``, which ``pen_top`` joins with ``pen_gfinv`` by
OR on the variable state port. An uncorrectable word fails the phase with
ECC_ERROR, and an abort stops it as section 2.5 describes. Commands already
queued for ``pen_inact`` when the phase stops are still sent, each held until
it is taken, and the unit answers ``done`` only once ``pen_inact`` is idle.

The ELIM phase costs two cycles a segment for the sweep, and two cycles an
arrival, the arrival bitmap read and the reduction of the arrival rows
besides, about 2n + 200 cycles or near 4,300 for the team code (n = 2,048).
Clearing the failed-segment store in the phase itself would add n cycles.
A DECODE with KEEP changes nothing in ``pen_peel``. Its image is built by
``pen_state`` from the variable state and the vectors that the phase leaves.

The ports below are added to ``pen_peel``.

=====================  ====  ===============  ==================================
Port                   Dir   Type             Function
=====================  ====  ===============  ==================================
i_vs_wr_valid          in    logic            variable state writes of a state
i_vs_wr_index          in    [IDX_W-1:0]      load, from ``pen_state``, taken
i_vs_wr                in    vstate_t         while the unit is idle
o_vs_wr_ready          out   logic
i_state_info           in    state_info_t     kind and columns of the image
o_resume_sum           out   resume_sum_t     RESUME result, with ``o_done``
=====================  ====  ===============  ==================================

9 Coefficient vectors (pen_inact)
=================================

``pen_inact`` holds one 128-bit coefficient vector per erased ordinal in a
4,096-word SEC-DED RAM, and one 128-bit accumulator. It executes the
``inact_cmd_t`` commands of ``pen_peel`` in order, one a cycle.

===========  ===============================================================
Command      Action
===========  ===============================================================
INACT_UNIT   vector of ``ordinal`` := e_column
INACT_TERM   accumulator ^= vector of ``ordinal``
INACT_STORE  vector of ``ordinal`` := accumulator, then accumulator := 0
INACT_ROW    accumulator to ``pen_dense`` as the row of check ``tag``, then
             accumulator := 0
INACT_TEST   vector of ``ordinal`` to the determinacy test of ``pen_dense``
             with ``tag``
===========  ===============================================================

A STORE or ROW waits until the reads of the TERMs before it have returned,
and a TEST waits until every earlier ROW has been taken by ``pen_dense``. A
TERM after a STORE to the same ordinal reads the stored value. ``o_idle`` is
high when no command, row or test is held in ``pen_inact`` or ``pen_dense``.
An uncorrectable word sets ``o_err`` until the next ``i_start``, and its
value is not used. The unit never reads an ordinal that was not written in the
current phase, because ``pen_peel`` issues TERM and TEST only for variables
whose ``zero_vec`` is clear.

==================  ====  ===============  ====================================
Port                Dir   Type             Function
==================  ====  ===============  ====================================
i_start             in    logic            new structure phase, clears
                                           ``o_err`` and the accumulator
i_cmd_valid         in    logic            commands from ``pen_peel``
i_cmd               in    inact_cmd_t
o_cmd_ready         out   logic
o_row_valid         out   logic            leftover rows to ``pen_dense``
o_row               out   gf2_vec_t
o_row_check         out   [IDX_W-1:0]
i_row_ready         in    logic
o_test_valid        out   logic            vectors to test, to ``pen_dense``
o_test_vec          out   gf2_vec_t
o_test_tag          out   [IDX_W-1:0]
i_test_ready        in    logic
i_dense_idle        in    logic
o_idle              out   logic
o_err               out   logic
o_ecc_ce, o_ecc_ue  out   [ECC_CNT_W-1:0]  SEC-DED events
==================  ====  ===============  ====================================

9.1 Label array
---------------

For location (section 8.9) ``pen_inact`` holds a label array of 128 words of
32 bits in flops, cleared by ``i_start``. Two further commands use it.

===========  ===============================================================
Command      Action
===========  ===============================================================
INACT_LABEL  label array[j] ^= ``label`` for every column j set in the
             vector of ``ordinal``
INACT_LSEND  label array entries 0 to 127 to ``pen_dense``, one a cycle
===========  ===============================================================

Commands keep their order, so an LSEND sends the array with every earlier
LABEL applied. The label stream has no backpressure, and ``o_idle`` is low
until its last entry has been sent and taken by ``pen_dense``. A LABEL reads
the vector through the same RAM port as a TERM, and an uncorrectable vector
sets ``o_err`` and leaves the array unchanged.

An LSEND is taken once the reads of earlier TERMs and LABELs have returned,
no row is held for ``pen_dense`` and ``i_dense_idle`` is high, so every
earlier row has been reduced before the first entry. Its entries leave in
column order, one a cycle, from the second cycle after the LSEND is taken. A
LABEL or ROW waits while an LSEND is sending. The array keeps its values, so
a later LSEND sends them again with the LABELs taken since.

==================  ====  ===============  ====================================
Port                Dir   Type             Function
==================  ====  ===============  ====================================
o_lab_valid         out   logic            label array entry to ``pen_dense``
o_lab_col           out   [COL_W-1:0]      its column
o_lab               out   [LABEL_W-1:0]    its value
==================  ====  ===============  ====================================

9.2 State vectors
-----------------

A state load writes the vector of each open variable of an ELIM image at its
rank in the open set, through a write port that ``pen_state`` drives while
``pen_inact`` holds no command. A write is taken only in a cycle in which no
command is offered and no read, row, test or label entry of an earlier
command is still held. The data phase of a RESUME and the image write read
vectors through a read port that ``pen_top`` shares between ``pen_sched`` and
``pen_state``, which never run at the same time. A read is answered two
cycles later with the corrected vector, in request order, without
backpressure, and ``o_vr_rsp_ecc`` marks an uncorrectable word. A port read
is taken only in a cycle without a command access to the RAM or a write, and
it never sets ``o_err``.

One command is added. ``INACT_VROW`` sends the vector of ``ordinal`` to
``pen_dense`` as a row of check ``tag``, without the accumulator, and waits
as a ROW does. The vector is read into the row register, so a VROW is taken
only while that register is empty and no other VROW read is in flight, and
a ROW or LSEND waits for a VROW read in flight. Rows of VROWs therefore leave
at most one every four cycles. An uncorrectable vector sets ``o_err`` and no
row is sent. A RESUME phase sends only VROW and TEST, so every vector it
reads was written by the state load of the same job.

==================  ====  ===============  ====================================
Port                Dir   Type             Function
==================  ====  ===============  ====================================
i_vw_valid          in    logic            vector write of a state load
i_vw_ordinal        in    [IORD_W-1:0]
i_vw_vec            in    gf2_vec_t
o_vw_ready          out   logic
i_vr_valid          in    logic            vector read of ``pen_sched`` or
i_vr_ordinal        in    [IORD_W-1:0]     ``pen_state``
o_vr_ready          out   logic
o_vr_rsp_valid      out   logic
o_vr_rsp            out   gf2_vec_t
o_vr_rsp_ecc        out   logic
==================  ====  ===============  ====================================

10 Dense elimination (pen_dense)
================================

``pen_dense`` reduces the leftover rows to reduced row echelon form over the
inactive columns. The pivot row of column c, its transform and the inactive
variable of column c are held in flops indexed by column, with a pivot bit a
column. Every incoming row must be reduced against every pivot row at once,
so they cannot sit in a RAM with one access a cycle. The unit takes a row
every two cycles.

For an incoming row r, the next pivot source index is the rank so far. The row
is reduced in one step, ``r' = r ^ XOR P[c]`` over the pivot columns c with
``r[c]`` set, and its transform in the same step,
``t' = e_rank ^ XOR T[c]``. A zero ``r'`` is dropped. Otherwise its lowest set
bit p becomes a new pivot column with ``P[p] = r'`` and ``T[p] = t'``, every
pivot row with bit p set is XORed with ``r'`` and its transform with ``t'``,
the check of the row is kept as the check of source ``rank``, and the rank
increases. The rows stay in reduced row echelon form.

A test vector a is reduced the same way, one a cycle, and is determined when
the result is zero. Results leave in test order. A test is reduced against
every row accepted in an earlier cycle, because no test is accepted while a
row waits for reduction. Column c is free when c is below the number of
registered columns and not a pivot. The pivot of column c is determined when
its pivot row has no free column. The query port answers index i with the
pivot and determined bits, variable and transform of column i and the check of
pivot source i, one cycle after the request, one request a cycle. The variable
of an unregistered column, the transform of a column that is not a pivot and
the check of a source at or above the rank read as zero. Nothing of an earlier
phase is used, because ``i_start`` clears the pivot bits, the rank and the
column count.

Columns must be registered in order from 0, before any row or test that uses
them, and a row or test vector must have no bit at or above the number of
registered columns. ``i_start`` is only given while ``o_idle`` is high.

==================  ====  ===============  ====================================
Port                Dir   Type             Function
==================  ====  ===============  ====================================
i_start             in    logic            new structure phase
i_col_valid         in    logic            inactive column registration
i_col               in    [COL_W-1:0]
i_col_var           in    [IDX_W-1:0]
i_row_valid         in    logic            leftover rows
i_row               in    gf2_vec_t
i_row_check         in    [IDX_W-1:0]
o_row_ready         out   logic
i_test_valid        in    logic            vectors to test
i_test_vec          in    gf2_vec_t
i_test_tag          in    [IDX_W-1:0]
o_test_ready        out   logic
o_test_valid        out   logic            test results, no backpressure
o_test              out   dense_test_t
o_rank              out   [INACT_W-1:0]
o_idle              out   logic            no row or test in progress
i_dq_valid          in    logic            result query
i_dq_index          in    [COL_W-1:0]
o_dq_rsp_valid      out   logic
o_dq_rsp            out   dense_info_t
==================  ====  ===============  ====================================

10.1 Source labels
------------------

For location ``pen_dense`` holds a source label array of 128 words of 32
bits in flops, cleared by ``i_start``. Each entry of the label stream of
``pen_inact`` with column j, when j is a pivot column, XORs its value into
the source label of every pivot source named by the transform of j:
``src_label[s] ^= lab`` for every s with bit s of ``T[j]`` set. An entry of a
column that is not a pivot changes nothing. The unit takes one entry a cycle,
and ``o_idle`` is low while an entry is being applied. The query response of
index i carries ``src_label[i]`` beside ``src_check``. The sums make the
transposed transform of section 8.9: the label of a pivot source is the sum
of the labels of the pivot columns whose transform names it.

An entry selects the transform of its column through the multiplexer of the
query port, so a query must not be requested in the cycle of an entry. An
entry must also not arrive while a row is held or being reduced. The
transform is registered with the label and the source labels are updated in
the next cycle, so a query from the second cycle after an entry sees it.

==================  ====  ===============  ====================================
Port                Dir   Type             Function
==================  ====  ===============  ====================================
i_lab_valid         in    logic            label array entries of
i_lab_col           in    [COL_W-1:0]      ``pen_inact``, no backpressure
i_lab               in    [LABEL_W-1:0]
==================  ====  ===============  ====================================

10.2 RESUME rows and reduction
------------------------------

A RESUME from an ELIM image starts ``pen_dense`` empty and registers every
inactive column of the image. The arrival rows have bits on the free columns
only, so pivots arise only there, and the reduction, the transforms and the
query port work as for leftover rows. The pivot bits are driven on
``o_pivots`` and the free columns (registered and not a pivot) on
``o_free``, both from registers.

A test result gains ``touched``, set when the test vector has a bit on a
pivot column. For a RESUME the vector is the old r_v, so ``touched`` says
that r_v has a bit on a new pivot column, which is exactly when its partial
value changes.

The image write reduces each open vector through a reduce port. A reduce is
taken as a test is, one a cycle and not while a row waits, and a test offered
in the same cycle goes first. Its result, the reduced vector with
``touched``, leaves in order two cycles after it is taken, without
backpressure. The reduced vector is zero on every pivot column, and
``touched`` is set when it differs from the vector taken.

A reduce passes through the test pipeline and its reduction network, so the
unit holds one such network. The vector is registered on entry, the network
result is registered, and that register drives ``o_red_vec``. No port input
or output is therefore on a path through the network.

==================  ====  ===============  ====================================
Port                Dir   Type             Function
==================  ====  ===============  ====================================
o_pivots            out   gf2_vec_t        pivot columns
o_free              out   gf2_vec_t        free columns
i_red_valid         in    logic            vector to reduce, from
i_red_vec           in    gf2_vec_t        ``pen_state``
o_red_ready         out   logic
o_red_valid         out   logic            reduced vector, no backpressure
o_red_vec           out   gf2_vec_t
o_red_touched       out   logic
==================  ====  ===============  ====================================

11 RS inversion (pen_gfinv)
===========================

``pen_gfinv`` is the second step of an RS structure phase. On ``i_start`` it
reads the variable state of segments 0 to n − 1 through the data-phase port of
``pen_peel``, which it shares with ``pen_sched``, and keeps the erased
positions in index order (target t is erased ordinal t). With e erased
positions and r = n − k, e above r ends at once with ``ok`` clear. Otherwise
it reads the r × e submatrix of the coefficient table on the erased columns
through the table port of ``pen_codemem``, and runs Gauss-Jordan elimination
over GF(2^8) (polynomial 0x11D) with a row transform X, pivoting over all r
rows (the first unused row with a non-zero entry in the column), so that any
table of an MDS code solves. A column without a pivot ends with ``ok`` clear.
The inverse of a pivot comes from a fixed multiply chain or a table, never a
divider, and rows are updated one a cycle. Each row holds its e table entries
and its row of X, 64 bytes at most, and X starts as the identity. The next
pivot is found as the rows are written, so a column costs r cycles and a few
for the scaling of its pivot row.

It then builds the recovery matrix column by column for every received
segment j in index order: the r table entries of column j are read and
``M[t][j] = Σ_i X[p_t][i] · H[i][j]`` is formed with 32 multipliers, one row
i a cycle, where p_t is the pivot row of target t. Column j is stored as
``ceil(e / 4)`` words of four coefficients at address ``8 j + group`` of a
SEC-DED two-port RAM of 2,048 words, target ``4 group + l`` in byte l. Bytes
of targets at or above e are zero, and the words of erased segments are not
written. ``o_done`` pulses when the last column is stored. An uncorrectable
word in the variable state or the table sets ``ecc_error``. An uncorrectable
word of the RAM is returned with ``ecc_error`` on ``o_m_rsp``, and
``pen_sched`` fails the data phase. ``o_res`` holds until the next
``i_start``, and ``pen_sched`` uses ``o_res.ok`` in the bitmap phase. An
abort or an error ends the phase with ``ok`` clear once the reads in flight
have returned.

The variable state port is shared with ``pen_sched``, and the two never run
at the same time. ``pen_top`` joins their requests by OR and gives the
responses to both, and each takes only the responses of the reads it has out.

Table word ``w`` of row i of a slot is at edge pool offset
``i · ceil(n / 2) + w`` from the slot's edge base and holds H[i][2w] in bits
7:0 and H[i][2w + 1] in bits 15:8.

==================  ====  ===============  ====================================
Port                Dir   Type             Function
==================  ====  ===============  ====================================
i_job               in    job_t            n, k, profile
i_abort             in    logic            section 2.5
i_start             in    logic            from ``pen_jobq``
o_done              out   logic
o_res               out   gfinv_res_t
i_locate            in    logic            start of a location phase, from
                                           ``pen_jobq``
o_loc               out   loc_res_t        location result
i_syn               in    gf_syn_t         syndrome, from ``pen_xeng``
o_mark_valid        out   logic            located segment, to the
o_mark_seg          out   [IDX_W-1:0]      failed-segment store
o_var_req_valid     out   logic            variable state reads, as
o_var_req           out   [IDX_W-1:0]      ``pen_sched`` does them
i_var_req_ready     in    logic
i_var_rsp_valid     in    logic
i_var_rsp           in    vstate_t
i_var_rsp_ecc       in    logic
o_tab_req_valid     out   logic            table reads from ``pen_codemem``
o_tab_req           out   tab_req_t
i_tab_req_ready     in    logic
i_tab_rsp_valid     in    logic            in request order, no backpressure
i_tab_rsp           in    tab_rsp_t
i_m_req_valid       in    logic            recovery matrix reads of
i_m_req             in    gfm_req_t        ``pen_sched``
o_m_rsp_valid       out   logic            two cycles after the request
o_m_rsp             out   gfm_rsp_t
o_ecc_ce, o_ecc_ue  out   [ECC_CNT_W-1:0]  SEC-DED events
==================  ====  ===============  ====================================

11.1 CHECK jobs
---------------

With ``i_job.flags.check`` set, ``pen_gfinv`` also runs with no erased
position, and its elimination reduces every one of the r rows on the erased
columns, as it does without CHECK. The s = r − e rows that are not pivots
then hold zero on every erased column, and their transform rows are the
residual checks, numbered q = 0 to s − 1 in increasing row order. Target
``e + q`` of every received column holds the residual coefficient
``h'(q, j) = Σ X[u_q][i] · H[i][j]``, u_q being the q-th unused row, formed
by the same 32 multipliers in the same cycles as the recovery coefficients.
Every received column then stores ``ceil(r / 4)`` words. ``o_res.residual``
is s when ``ok`` is set and CHECK is set, and 0 otherwise. With e = 0 the
transform is the identity and every row is residual. The unused rows are
numbered after the last column is swept, one row a cycle, so a CHECK job
costs r cycles more than the same job without CHECK, besides the longer
columns.

11.2 Location
-------------

``i_locate`` starts a location phase after a data phase whose residual
checks failed, with s ≥ 3. Nothing has changed the recovery matrix RAM or
the erased positions since the structure phase. ``i_syn`` holds the syndrome
S of the first failing stripe from ``pen_xeng`` (section 13.5), stable for
the whole phase. Let a be the lowest q with S(q) not zero. For every
received segment j in index order, the residual coefficients of column j are
read through the read port of the RAM, which ``pen_sched`` does not use
during the phase, and the column matches when ``h'(a, j)`` is not zero and
``S(q) · h'(a, j) = S(a) · h'(q, j)`` for every q below s. The test is
pipelined at one RAM word a cycle, so the phase costs about
``(ceil(r / 4) − floor(e / 4))`` cycles a received segment.

The result in ``o_loc`` is ``LOC_NONE``, ``LOC_ONE`` with the segment in
``seg``, or ``LOC_MANY``, and holds until the next ``i_start`` or
``i_locate``. With S zero nothing matches. With ``LOC_ONE``, ``o_mark_valid``
pulses once with the segment in ``o_mark_seg`` at least one cycle before
``o_done``, and ``pen_top`` passes it to the failed-segment store of
``pen_peel`` (section 8.5), so the next attempt erases the segment. An
uncorrectable RAM word sets ``ecc_error`` and ``LOC_NONE``, and nothing is
marked. ``i_abort`` stops the phase as section 2.5 describes, with
``LOC_NONE`` and nothing marked. ``o_done`` answers ``i_locate`` as it answers
``i_start``.

The phase runs in ``pen_gfinv_locate``. Two setup cycles find a with a
priority encoder over the s low bytes of S, then take S(a) and the group of
target ``e + a``. Bytes of S at and above s are ignored. When the s low
bytes are all zero, no word is read and the phase ends with ``LOC_NONE``.
Otherwise each received column is read from the word that holds
``h'(a, j)``, wrapping round groups ``floor(e / 4)`` to ``floor((r − 1) / 4)``,
so ``h'(a, j)`` is held before the other words of the column are compared.
An erased segment costs one cycle without a read. Every word then passes
the stages below, one word a cycle with no stall.

=======  ======  ==============================================================
Stage    Cycle   Work
=======  ======  ==============================================================
read     0       RAM read of word ``8 j + g``
RAM      1, 2    SRAM and SEC-DED correction in ``pen_ecc_tp``
word     3       the word, ``h'(a, j)`` from the first word of the column, the
                 bytes ``S(4 g + l − e)`` of its lanes and the mask of lanes
                 that hold residual targets
compare  4       ``S(q) · h'(a, j) = S(a) · h'(q, j)`` on each masked lane,
                 two multiplies and a byte compare, ANDed over the lanes
count    5       result ANDed over the words of the column, ``h'(a, j)`` not
                 zero, matching columns counted up to two
=======  ======  ==============================================================

Each stage holds at most one GF(2^8) multiply and a compare, or a 32-to-1
byte select, between registers. The pipeline has 8 multipliers, four 32-to-1
byte selects on ``i_syn`` and about 200 flip-flops. It drains after the last
read, and the mark and ``o_done`` follow. A phase with S not zero costs
``(n − e) · w + e + 10`` cycles from ``i_locate`` to ``o_done``, where
``w = ceil(r / 4) − floor(e / 4)`` is the number of words of a column. The
phase does not change ``o_res``. Its reads are not returned on ``o_m_rsp``,
and the assertions of the unit check that ``pen_sched`` issues no read during
the phase.

The location cycle counts below were measured by ``make test-gfinv`` on the
RS (255, 223) tables, with S the multiple of one residual column.

=====  ====  =======  ======================================
e      s     Cycles   Test
=====  ====  =======  ======================================
10     22    1,490    ``gfinv_locate_255_223_e10``
29     3     265      ``gfinv_locate_255_223_e29``
=====  ====  =======  ======================================

Synthesis of the whole unit (``make synth-pen_gfinv``) meets the 12.5 ns
clock at the slow corner with 0.47 ns to spare by the layout estimate. The
worst path into the location pipeline ends at the anchor register, with
1.15 ns to spare in the netlist with wires by fan-out. The location phase
adds about 74,000 um² and 6,600 cells to the unit.

12 Data-phase program (pen_sched)
=================================

12.1 Operations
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
TEST        test ``beats`` words of slot ``src_slot`` for zero, as residual
            check ``seg`` (section 13.5)
END         end of the phase
==========  =================================================================

Applying a beat to a group updates, for each lane l with ``grp.valid[l]``,
word b of slot ``grp.slot[l]`` to ``coef[l] · beat``, plus the old word
unless ``grp.load[l]``, over GF(2^8) bytewise with polynomial 0x11D. Binary
programs use coefficient 1, and coefficient 0 with ``load`` clears a slot. A
source word applied only with coefficient 0 and ``load`` is not checked and
poisons nothing, so a clear never reports an unwritten word as an error. The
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

12.2 Homes
----------

A stripe is 256 bytes, so a segment of T bytes has ``S = ceil(T / 256)``
stripes, the last of ``T / 16 − 16 (S − 1)`` beats. An erased variable is
written when it is resolved and either a source segment or a parity segment
under ENCODE or RESTORE_PARITY. Its final home F(v) is its own segment when it
is written and the job has no TRAILERS, and scratch slot ``ordinal(v)``
otherwise. Its pass-1 home is F(v) when ``zero_vec`` is set and scratch slot
``ordinal(v)`` when it is clear, so a partial value never reaches a segment.
Scratch slot ``erased + s`` holds the syndrome of pivot source s.

12.3 Binary data phase
----------------------

For each stripe, pass 1, the dense step and pass 2 run in turn. The dense
step and pass 2 run only when ``inactivations`` is non-zero and
``cap_inact`` is clear.

Pass 1 walks record entries 0 to ``rec_len − 1``. Entry i = (v, c) uses symbol
slot ``i mod 64``. For every other variable u in the row list of c, in list
order:

* u received: FETCH stripe s of segment u;
* u inactive: nothing;
* u peeled (erased and not inactive, determined or not) at entry
  ``p = rec_index(u)`` with ``0 < i − p < 64``: SLOT from slot ``p mod 64``,
  which still holds it;
* u peeled earlier otherwise: FETCH stripe s of u's pass-1 home.

A member is classed by its ``erased`` and ``inactive`` bits only, because the
sweep clears ``resolved`` on peeled variables that are not determined, and
their values are still needed by later entries.

The first operation loads the slot and later ones accumulate. A check with no
other variable to add clears the slot with a SLOT from the target itself with
coefficient 0 and ``load``. A STORE then writes the slot to stripe s of v's
pass-1 home.

The dense step first forms, for each pivot source s below the rank, the
syndrome of its check: the sum of every variable of the row that is not
inactive, received ones from their segments and peeled ones from their
pass-1 homes, stored to scratch slot ``erased + s``. Then for each column j
that is a pivot, the sum of the syndromes named by its transform is stored to
F(w), w being the column's inactive variable. A free column stores nothing,
and its variable counts as zero.

Pass 2 walks record entries ``rec_first`` to ``rec_len − 1`` as pass 1 does,
with final values. An inactive u with ``zero_vec`` set adds nothing, and
another inactive u is fetched from F(u). A peeled u comes from slot
``p mod 64`` when ``rec_first ≤ p`` and ``0 < i − p < 64``, and from F(u)
otherwise. The slot is stored to F(v). An END closes the phase.

The data phase costs one pass over the peeled edges, a second over the edges
of entries from ``rec_first``, the edges of the pivot rows and the transform
sums.

The walks sit in ``pen_sched_walk``. It issues record reads and elimination
queries in the order above, up to four record reads and two queries ahead,
and keeps a tag of each in issue order, so that the responses of the two
ports become one stream of entries. The response port of ``pen_dense`` is
shared with ``pen_peel``, and ``pen_sched`` takes only the response in the
cycle after one of its own queries.

12.4 RS data phase
------------------

An RS job has e erased segments, target t being erased ordinal t, in scratch
slot t and symbol slot t. For each stripe, every received segment j in index
order whose column of the recovery matrix is not all zero is fetched once, as
a chain of ``ceil(e / 4)`` groups with lanes ``4 g`` to ``4 g + 3`` on slots
``4 g + l`` and the coefficients of words ``8 j + g``. The first fetch of the
stripe loads the slots and later ones accumulate. Then each target is stored
to F(v), except that without TRAILERS a target that is not written is not
computed. The recovery matrix is read on ``o_m_req`` and ``i_m_rsp``, and the
variable state gives received and erased segments. The RS program, its
commit (a COPY for every written erased segment, in index order) and its
variable walks sit in ``pen_sched_rs``. In the bitmap phase of an RS job an
erased variable counts as resolved when ``i_rs_ok`` is set. A parity-only
DECODE does not start ``pen_gfinv``, so its ``i_rs_ok`` is left from an
earlier job. That value decides no bit and no count, because the job
requests none of its erased segments.

Without TRAILERS, the lanes of targets that are not written are not valid, a
group without a valid lane is left out of the chain, and a column counts as
zero when it is zero on the valid lanes. A stripe that no column feeds clears
its target slots with a chain of SLOT operations with coefficient 0 and
``load`` before its stores. The variable state of all n segments is read at
the start of the data phase and again at the start of the commit.

12.5 Commit and bitmap
----------------------

The commit phase copies, for every written variable in record order and then
for every pivot column's written inactive variable in column order, scratch
slot ``ordinal(v)`` to segment v with a trailer, then ends. The bitmap phase
reads the variable state of all n variables in index order, writes
``ceil(k / 128)`` BITMAP beats and ends. It counts recovered, restored and
unrecovered segments and sets ``incomplete`` when a segment the job should
write was not determined. The check pass (PH_BITMAP_CHECK) makes the same
walk and the same counts but sends no operation to ``pen_xeng``, not even the
END. It answers ``done`` once the walk has ended and every variable state read
has returned, with ``ecc_error`` set when a word was uncorrectable and the
other error flags clear. With ``i_failed`` no erased variable counts as
written, so every erased or failed source bit is set and the recovered and
restored counts are 0, also for segments committed before an abort. The
failed segments of the last data phase come with the variable state words,
marked erased by ``pen_peel`` (section 8.4). These counts in ``o_res`` are
valid after the bitmap phase only. With ``i_unknown`` no variable state is read, all k bits are set
and ``incomplete`` is set.

12.6 New ports
--------------

The ports below are added to ``pen_sched``.

=================  ====  ============  ==========================================
Port               Dir   Type          Function
=================  ====  ============  ==========================================
i_abort            in    logic         section 2.5
o_dq_valid         out   logic         elimination result query, shared with
o_dq_index         out   [COL_W-1:0]   ``pen_peel``
i_dq_rsp_valid     in    logic
i_dq_rsp           in    dense_info_t
o_m_req_valid      out   logic         recovery matrix reads
o_m_req            out   gfm_req_t
i_m_rsp_valid      in    logic
i_m_rsp            in    gfm_rsp_t
i_rs_ok            in    logic         ``o_res.ok`` of ``pen_gfinv``
=================  ====  ============  ==========================================

12.7 CHECK program
------------------

With ``i_job.flags.check`` set, the binary data phase changes as follows.

* Every erased variable's final home F(v) is scratch slot ``ordinal(v)``,
  as with TRAILERS, and the commit phase runs as with TRAILERS. Its COPY
  operations carry a trailer beat only with TRAILERS.
* After pass 2 of each stripe (after pass 1 when the dense step and pass 2
  do not run), the program adds one sum for each residual check. Residual r is
  record word ``i = rec_len + r`` (``i_peel_sum.residual`` entries), read
  through the record port, and its sum uses symbol slot ``i mod 64``. For
  every variable u in the row list of its check c, in list order:

  * u received: FETCH stripe s of segment u, with ``crc`` under TRAILERS, as
    every FETCH of a received segment;
  * u inactive with ``zero_vec`` set: nothing;
  * u peeled at entry ``p = rec_index(u)`` with ``0 < i − p < 64``, when the
    dense step does not run or ``rec_first ≤ p``: SLOT from slot ``p mod 64``,
    which still holds its final value;
  * any other erased u: FETCH stripe s of F(u).

  The first operation loads the slot and later ones accumulate, and a check
  with no operation clears the slot with a SLOT of coefficient 0 and
  ``load``. A TEST of the slot follows, with ``seg`` c, ``stripe`` s and the
  stripe's ``beats``. The residual sums are a fifth walk of
  ``pen_sched_walk``, read ahead as the record walks are.
* The data phase runs with ``residual`` not 0 even when no erased variable is
  determined or nothing is erased. Pass 1 still computes every record entry,
  because a residual check may read an undetermined peeled variable from its
  home, and with nothing erased the program holds only the residual sums.

The slot rule keeps the values stored by the last entries before the
residual sums on chip. Their STORE operations are the ones most likely to be
still waiting for a write response, and a FETCH of them would be held by the
address fence of ``pen_xeng``.

``i_check_failed`` from ``pen_xeng`` is high once a TEST of the phase has
failed. Location needs every failing check of the first failing stripe
(interface specification, section 10.3), so every TEST of that stripe is
made whatever the latency of the reads. When the flag rises, the residual
walk in progress is finished, through the last TEST of its stripe, if one of
its TESTs has already been made, because the failure may be its own.
Otherwise the failure is of an earlier stripe, whose TESTs have all been
made, and nothing more of the current stripe is computed. The residual walk
that is finished can belong to the stripe after the failing one, whose
failures ``pen_xeng`` does not report. After that point the program
continues as follows.

* Without TRAILERS, no further request is made, the walk drains, and the
  program ends with END.
* With TRAILERS, no STORE, SLOT or TEST is made, and the walk goes on to the
  last stripe so that every claim and trailer compare still happens in stripe
  order. Every FETCH of a received segment that the program makes in pass 1,
  the syndromes and the residual sums is still made, with ``crc``, in program
  order. Such a FETCH has no valid lane, and ``pen_xeng`` reads and checks it
  and applies it to no slot. The columns and pass 2 are skipped, because the
  rows of pass 2 are those of pass 1 in the same stripe and the columns read
  no segment. Each received segment that the program reads thus still gets its
  first read of every stripe, in increasing stripe order. A segment in several
  of these rows is read again, as in the full program.

Up to three operations that were already in the output pipeline when the
flag rises are still sent. They can include a STORE, which writes scratch
only, or a TEST, which ``pen_xeng`` reports only when it belongs to the
failing stripe.

A CHECK job has no commit when ``check_error`` or ``crc_error`` is set in
``o_res``, because ``pen_jobq`` starts no commit phase then. ``o_res.check_error``
is ``check_error`` of ``pen_xeng``.

The port below is added to ``pen_sched``.

=================  ====  ============  ==========================================
Port               Dir   Type          Function
=================  ====  ============  ==========================================
i_check_failed     in    logic         a TEST of the phase failed, from
                                       ``pen_xeng``
=================  ====  ============  ==========================================

12.8 RS CHECK program
---------------------

With ``i_job.flags.check`` set, the RS data phase changes as follows, with
s = ``i_rs_residual`` and e erased targets.

* Every written target goes to scratch slot t, as with TRAILERS, and the
  commit phase runs as with TRAILERS. Its COPY operations carry a trailer
  beat only with TRAILERS.
* Targets ``e`` to ``e + s − 1`` are the residual checks, in symbol slots
  ``e + q``, and their lanes are always valid. A column is then fetched as a
  chain of ``ceil((e + s) / 4)`` groups, and the target lanes follow the
  rules of section 12.4.
* After the stores of the stripe, each residual slot is tested in q order by
  a TEST with ``seg`` q, ``stripe`` s and the stripe's ``beats``. With
  nothing erased there are no stores, and the TESTs follow the fetches. A
  stripe that no column feeds clears the residual slots with the target
  slots.
* The data phase runs with s not 0 even when nothing is erased or no erased
  segment is written. A commit with nothing written sends only its END.

``i_check_failed`` ends the program as in section 12.7. When the flag rises
while the program is making the TESTs of a stripe, they are finished through
the last one. Otherwise nothing more of the current stripe is computed,
except that a chain already begun is finished, because a chain cannot be cut
short. Without TRAILERS the program then ends with END. With TRAILERS it goes
on to the last stripe. Every received segment that the program reads gets
one FETCH with ``crc``, no valid lane and no chain, for each stripe in which
it has not yet been read, the current stripe included. No STORE, SLOT or
TEST is made. The recovery matrix is still read column by column to find the
segments that the program reads, so the columns are walked at the rate of
the full program.

The port below is added to ``pen_sched``.

=================  ====  ==============  ========================================
Port               Dir   Type            Function
=================  ====  ==============  ========================================
i_rs_residual      in    [RS_RES_W-1:0]  ``o_res.residual`` of ``pen_gfinv``
=================  ====  ==============  ========================================

12.9 KEEP and RESUME programs
-----------------------------

A job with KEEP and every RESUME add one to every work slot index before its
address is formed, because scratch slot 0 holds the generation word. E is
``i_state_info.erased`` for a RESUME from an ELIM image and
``i_peel_sum.erased`` otherwise.

A binary DECODE with KEEP and no capacity flag runs the program of section
12.3 with the syndrome of pivot source s in work slot ``2 E + s`` instead of
``erased + s``. Pass 2 and the dense step already leave the partial value
q_v of every open variable in work slot ``ordinal(v)``: an open peeled
variable is not written, so F(v) is its work slot, and the inactive variable
of an undetermined pivot column gets its sum of syndromes there. A free
inactive variable gets nothing, and its value counts as zero. A RESUME from
an ERASURES image runs as a DECODE with KEEP, with or without KEEP, and any
other job with KEEP runs the program of a DECODE.

A RESUME from an ELIM image runs the program below for each stripe s, with p
new pivots and the lists of section 8.11. The work slot of a partial value
is ``ordinal`` for ``QSLOT_A`` and ``E + ordinal`` for ``QSLOT_B``, taken
from ``rec_index`` of the variable state, and the other slot of a variable
is the B slot for ``QSLOT_A`` and the A slot otherwise.

#. Syndromes. For each arrival list entry u with source index i: FETCH
   stripe s of segment u (with ``crc`` under TRAILERS), then FETCH stripe s
   of its partial value unless its slot is ``QSLOT_NONE``, and STORE to work
   slot ``2 E + i``. Under TRAILERS an entry without a source gets one FETCH
   with ``crc`` and no valid lane, so that every used arrival of the open set
   is checked.
#. Columns. For each new pivot column c in column order, j being its rank
   among them, the transform of c is queried, the syndromes it names are
   summed, and the sum c*_c is stored to work slot ``2 E + p + j``.
#. Touched variables. For each touched list entry v, the vector of v is read
   on the vector port and masked with ``i_pivots``. The sum starts from the
   partial value of v (nothing for ``QSLOT_NONE``) and adds the column value
   of every set bit. It is stored to segment v when v is newly determined and
   written and the job has no TRAILERS, and to the other slot of v
   otherwise. A newly determined variable that is not written is skipped.
#. END.

The items of the program are numbered from 0 in program order, and an item is
an entry that forms a value: the arrival list entries with a source, then the
p columns, then the touched list entries that are not skipped. An arrival
entry without a source forms nothing and is not an item, and neither is a
skipped touched entry. Item x forms its value in symbol slot ``x mod 64``, so
the syndrome of source i is item i and the value of column j is item ``p +
j``, their work slots less 2E. A syndrome or column value of item y that item
x uses is taken from symbol slot ``y mod 64`` with a SLOT when ``x − y`` is
below 64, as in section 12.3, and fetched from its work slot otherwise.
Partial values come from earlier jobs and are always fetched. The rank of a
column among the pivots is a prefix count of ``i_pivots``, registered before
use. The commit under TRAILERS copies, for each touched list entry flagged as
newly determined and written, its other slot to segment v with a trailer, in
list order. The bitmap phase is that of a DECODE. The program reads no
received segment other than the arrivals. For the team code near erasure
probability 0.47 (39 inactivations, rank 31, 609 open variables) with eight
parity arrivals, every open variable is touched and costs a FETCH of its
partial value, about four column terms and a STORE. That is about 3,700
operations a stripe, or 3,400 with seven arrivals, against about 7,500
estimated for a DECODE of the union.

The work slots are formed from a base one stride above the scratch base,
so the index of the address arithmetic is the work slot itself. The base is
summed from registered copies of the job and is ready two cycles after the
job, well before the first address of a phase. The program of a RESUME from
an ELIM image sits in ``pen_sched_resume``, with its list reads in
``pen_sched_resume_fetch``. It reads up to four list entries ahead
of the operation it makes, each through a record read, a variable state
read and, for a touched entry, a vector read, in that order. A touched
entry that is newly determined and not written is skipped without a vector
read. The item number ``p + j`` of every column is held in a table of 128
entries that is filled eight columns a cycle in the 16 cycles after the
start, and a touched entry waits until it is full. The lowest column or
source left in a vector or transform is picked one cycle ahead of its
operation, so an entry with such terms costs up to two cycles more than its
operations. The commit
reads the variable state of every touched entry for its slot. An ECC error
on a record, variable state or vector read drops the rest of the program,
drains the reads in flight and ends with END, and ``o_res.ecc_error`` is
set. The unit testbench (``make test-sched``) runs the program on a
symbolic model of the segments and slots and compares every value it
leaves with q'_v and the column values formed from their definitions.

The ports below are added to ``pen_sched``.

=================  ====  ============  ==========================================
Port               Dir   Type          Function
=================  ====  ============  ==========================================
i_state_info       in    state_info_t  fields of the loaded image
i_resume_sum       in    resume_sum_t  list lengths and new pivots
i_pivots           in    gf2_vec_t     ``o_pivots`` of ``pen_dense``
o_vr_valid         out   logic         vector reads from ``pen_inact``
o_vr_ordinal       out   [IORD_W-1:0]
i_vr_ready         in    logic
i_vr_rsp_valid     in    logic
i_vr_rsp           in    gf2_vec_t
i_vr_rsp_ecc       in    logic
=================  ====  ============  ==========================================

13 Symbol engine (pen_xeng)
===========================

13.1 Datapath
-------------

Operations from ``pen_sched`` pass a skid register and then the intake
register, where the queue, fence and claim checks are made. ``o_op_ready`` is
high while the skid register is empty, no END has been taken in the phase and
a register that reset clears has been set, so it is driven from registers
alone. It is also gated by ``i_rst_n``, which closes the port in the first
cycle of a reset. The port is still closed in the first cycle after reset, so
an operation offered then is taken in the second. An operation taken from the port moves
into the intake register in the next cycle when that register is empty or
its operation passes the checks in the same cycle. Otherwise it waits in the
skid register, and the port stays closed until it has moved on. The intake
register therefore still takes one operation a cycle, and the skid register
adds no cycle to an operation that finds the intake register free. An
operation held in the skid register at an abort or an error is passed on and
dropped at the intake register, as section 13.4 describes.

The symbol buffer is four banks of 256 words of 128 bits, one per lane, each
read and written every cycle. Slot s is words ``16 (s div 4)`` to
``16 (s div 4) + 15`` of bank ``s mod 4``. Operations execute in program
order at the lanes, and a slot read sees every earlier update of the slot.
Reads are issued ahead of execution, up to 16 in flight, so a FETCH costs one
cycle a beat and a group. A SLOT whose source shares a bank with a target
takes two cycles a beat.

A chain whose every group is a clear (each valid lane has coefficient 0 and
``load``) reads nothing. A FETCH chain of clears issues no memory read, a
SLOT chain of clears reads no bank word, and the targets are written with
zeros. In a chain with any other group the source is read and checked as
usual. A FETCH chain issues its read when its first such group is accepted,
and a FETCH with ``crc`` is always read. This includes a FETCH with ``crc``
and no valid lane, which ``pen_sched`` issues to complete the stripes after a
failing TEST (section 12.7). It makes its claim and CRC check as in section
13.2, with the trailer compare on the first read of a last stripe, and its
beats take one cycle each and are applied to no slot.

13.2 CRC
--------

A FETCH with ``crc`` is checked in two steps. Its stripe claim is made when
it is accepted, so that the length of its read is known before the read is
issued, and its CRC is advanced as its beats arrive. Only the head of a chain
claims and checks.

The claim reads the segment's word of the stripe-state RAM. A word is current
when its epoch equals the engine's epoch, and a word that is not current reads
as next stripe 0. The FETCH is the first read of its stripe in the attempt when
the next stripe equals ``stripe``, and the word is then written with the
engine's epoch and ``stripe + 1``. The first read of a last stripe reads
``beats + 1`` beats, the trailer beat following the payload, and every other
read of it reads ``beats``. The trailer beat of a segment is therefore read at
most once an attempt. A FETCH with ``crc`` holds the intake register for three
cycles while its claim is made, and the next claim is read after the write of
the previous one, so no forwarding is needed.

The first reads then enter the check in program order, and later reads pass
their beats through it unchecked. The CRC starts at 0xFFFFFFFF on stripe 0,
and a later stripe continues from the CRC that the first read of the previous
stripe left. When that read is the job just before, its CRC is taken directly.
Otherwise it is read from the CRC-value RAM, which a first read that is not of
a last stripe writes in the cycle after its last beat. A job's CRC-value read
is issued no earlier than the cycle after the job before it has started, and a
write takes the port ahead of any read, so the read follows the write of every
job except the one just before. This holds however short the jobs between the
two reads are, as in an RS (3, 2) job with T = 272, where the second segment's
one-beat last stripe follows its stripe 0 by two jobs and two beats.

The beats of the checked reads queue in an 8-beat FIFO, and the beat at its
head is moved into a head register, which is refilled in the cycle its beat is
taken. A 128-bit parallel CRC step advances the CRC from the head register one
beat a cycle, so the FIFO read is not in the path of the step. The first read
of a last stripe compares the CRC with the trailer beat in the head register
instead of writing it back. A mismatch pulses ``o_crc_fail_valid`` for one
cycle with the segment in ``o_crc_fail_seg``, and ``pen_peel`` records it for
the next structure phase. A commit copy computes the CRC of its payload on the
way through and writes the trailer beat after it.

The epoch has ``EPOCH_W = $clog2(SEGS + 1)`` bits (15 at 16,384 segments). It
advances at every END and skips 0, so it comes back to a value after
``2^EPOCH_W − 1`` attempts (32,767). A sweep pointer walks the stripe-state
RAM, one word a step, and writes each word with epoch 0. It steps in every
cycle the port is free while the attempt has written no stripe-state word,
and in the cycle of every END, when the engine is drained. It therefore passes
every word at least once in every ``SEGS`` attempts, and a word written in an
attempt is cleared before the epoch returns to that attempt's value. No clear
pass is ever waited for at the wrap. How far the sweep gets between two data
phases depends on the free cycles between them, which can be far fewer than
``SEGS``, so a word left by an earlier attempt can still be there when the
next attempt claims its segment.

The stripe-state RAM holds unknown words after reset. Until its pointer has
passed the whole RAM once, the sweep steps in every free cycle, because every
claim of that time lies below the pointer, and the claim of a segment at or
above the pointer waits. The wait is not taken in the block, because the
structure phase before every data phase writes the variable state of each of
the job's n segments, at most one a cycle, while the sweep runs one word a
cycle from reset and meets no other access before the first data phase. The
CRC-value RAM is never cleared, because a word is only read for a stripe whose
previous stripe was first read, and written, in the same attempt.

The two words are listed below. The SEC-DED check bits of the wrapper are
stored above the data bits.

=============  =========  ============  ==============================================
RAM            Bits       Field         Content
=============  =========  ============  ==============================================
stripe state   23:9       epoch         attempt that wrote the word, 0 for none
stripe state   8:0        next_stripe   first stripe not yet read in that attempt
stripe state   29:24      check         SEC-DED check bits
CRC value      31:0       crc           CRC register after the stripe last read first
CRC value      38:32      check         SEC-DED check bits
=============  =========  ============  ==============================================

Word v of each RAM belongs to segment v. The bit positions of ``epoch`` are
those at 16,384 segments. At a smaller ``SEGS`` the epoch is narrower and the
check bits move down with it.

A corrected word of either RAM is used as corrected, and an uncorrectable word
of either RAM sets ``ecc_error`` for the phase. An uncorrectable stripe-state
word makes the FETCH a later read that reads no trailer, and the claim writes
the word back as stale (epoch 0, next stripe 0) in the cycle it would have
written a claim. The flip therefore fails only the attempt whose claim met it,
and the next claim of the segment, in any later attempt, finds a clean word.

A corrected stripe-state word is written back in that same cycle by every
read that corrects it, so a single flip is counted once. A read that claims
its stripe writes the new claim as usual. Any other read writes the word as
it was read when it is current, and as stale when it is not. A stale word is
not written back with its old epoch, because the sweep may have cleared it
since the read, and that clear must stand. A current word needs no such care,
because the sweep is stopped while the attempt has written a claim.

A flip in a stale stripe-state word, one that the current attempt has not
written, has one of two outcomes. If a claim of the segment reads the word
first, that attempt ends with ``ecc_error`` and one uncorrectable word is
counted. If the sweep reaches the word first, it is overwritten without being
read, and the flip is neither counted nor reported. Which one happens depends
on how many free cycles the sweep has had and is left free. A flip in a word
that the current attempt has written is always found by the next claim of that
segment in the attempt, because the sweep is stopped then. A CRC-value word is
written before every read of it in an attempt, so only a flip made between that
write and the read is found.

13.3 Writes and fence
---------------------

A STORE or COPY gathers each burst of up to 64 beats on chip, with its SEC-DED
checked, before presenting the write command, and re-checks each beat as it
is sent. An uncorrectable beat found while sending completes the burst with
zero strobes and fails the job with ECC_ERROR. Every read or write address
range is compared with every earlier STORE and COPY target from the moment the
operation is accepted until its write response, and waits while they overlap.
The range of a FETCH with ``crc`` and ``last_stripe`` includes the trailer
beat, whether the claim reads it or not.

13.4 Errors
-----------

A beat with ``bus_error`` or ``ecc_error`` poisons every slot it is applied
to. A poisoned slot is never stored. After the first error ``pen_xeng``
issues no further request of the phase, drains its reads, and at END reports
the error in ``o_res`` with ``o_done``. ``o_done`` follows END once every
read has returned, the CRC check holds no job, and every write has its
response. Without an error, the last job of the check is the compare of the
last trailer beat, which can trail the read data by several cycles, because a
first read of a later stripe may wait for its CRC-value read while up to 9
beats (8 in the FIFO and one in the head register) queue in front of the
check. A failure found by that compare pulses ``o_crc_fail_valid`` at least
one cycle before ``o_done`` and is counted in the ``o_res`` given with it.

``i_abort`` acts as an error without an error flag: no further request is
issued, the operations up to END are taken and dropped, and ``o_done``
follows once every read has returned and every write has its response.

13.5 TEST
---------

A TEST operation reads ``beats`` words of slot ``src_slot`` in program order,
after every earlier update of the slot, and ORs them. The residual check
``seg`` fails when the result is not zero. A TEST costs one cycle a beat and
writes nothing. A poisoned word fails the job as in section 13.4, and the
TEST is then not reported.

The first failing TEST of a phase sets ``o_check_failed`` and keeps its
``stripe``. Both are cleared in the cycle of ``o_done``, so the flag is low
when the next phase starts, and ``o_res.check_error`` keeps the result. Each
failing TEST of that same stripe pulses ``o_chk_fail_valid`` for one cycle
with the check in ``o_chk_fail_check``, in program order, at most one a cycle.
A failing TEST of a later stripe is not reported. ``o_res.check_error`` is set
at END when a TEST failed.

A report follows the read of the TEST's last word by four cycles, and
``o_check_failed`` rises in the cycle of the first report. The flag is still
high in the cycle of ``o_done``, equal to ``o_res.check_error``, and is low
from the next cycle. Every report comes at least one cycle before ``o_done``.
A TEST that completes after an error or an abort of the phase is not reported,
and ``check_error`` then counts only the TESTs reported before.

For an RS job each reported TEST also gives the first byte b of the stripe
at which its slot is not zero (16 times the beat plus the byte lane, byte l
being bits ``8 l + 7`` to ``8 l`` of the word) and the value of that byte.
``pen_xeng`` keeps the syndrome S, one byte for each ``seg`` below 32, and
its byte position. The first report of a phase clears S, sets byte ``seg``
and keeps b. A later report with a lower b does the same, one with the same b
sets byte ``seg``, and one with a higher b changes nothing. S is then the
value of every residual check at the first byte at which any of them is not
zero, because a check whose first non-zero byte comes later is zero there.
``o_syn`` holds S until the first report of a later phase, so it is stable
during the location phase that follows. A report of a binary job leaves S as
it is, and a report with ``seg`` of 32 or more sets no byte but is otherwise
taken as above. Reset clears S and b.

The word of each TEST beat is registered after the bank read, its
correction and the source select. In the next stage, beside the last OR of
the TEST, the lowest non-zero byte lane of the word is found and its byte
picked, and the first beat of the TEST that has one gives b. A report
therefore keeps the timing given above, and ``o_syn`` shows its update from
the cycle of its ``o_chk_fail_valid`` pulse.

The ports are listed below.

=================  ====  ============  ==========================================
Port               Dir   Type          Function
=================  ====  ============  ==========================================
o_check_failed     out   logic         a TEST of the phase has failed
o_chk_fail_valid   out   logic         failing check of the first failing
o_chk_fail_check   out   [IDX_W-1:0]   stripe, to ``pen_peel``
o_syn              out   gf_syn_t      syndrome of an RS job, to ``pen_gfinv``
=================  ====  ============  ==========================================

14 State images (pen_state)
===========================

14.1 Operations
---------------

``pen_state`` reads and writes the state images and generation words of
interface section 11 on read port 4 and write port 2 of ``pen_axi``. It holds
no RAM. ``pen_jobq`` starts one of three operations with a one-cycle pulse,
and ``o_done`` answers it with the result in ``o_res``.

* A clear (``i_clear``) writes the generation word at ``i_job.scratch_base``
  as one beat of zeros, for a DECODE with KEEP before its structure phase.
  ``o_done`` follows the write response.

* A load (``i_load``) reads the header of ``i_job.state_in`` and the
  generation word at ``i_job.scratch_base``, checks them, reads the bitmaps
  and the body, and checks the image CRC. For either kind it writes the
  variable state of every segment into ``pen_peel``, and for an ELIM image
  the open variables and their vectors too.
* A save (``i_save``) builds the image of the job from the variable state
  of ``pen_peel``, the vectors of ``pen_inact`` and the elimination state of
  ``pen_dense``, and writes it at ``i_job.state_out``, followed by the
  generation word.

The load is made by ``pen_state_load``, and the clear and the save by
``pen_state_save``. The two share the image CRC register in ``pen_state``,
because no two operations overlap, and their types are in
``pen_state_pkg``. ``o_done`` comes one cycle after the block has finished,
and ``o_res`` holds the result from that ``o_done`` until the next one.
``bad`` is set only by a load, and never together with an error flag.

``o_info`` holds the fields of the image loaded last (``state_info_t``) from
the load's ``o_done`` until the next load. A save takes the generation from
them for a RESUME, and the free columns only for a RESUME from an ELIM image,
because after a DECODE they still hold the image of an earlier job.
``pen_peel`` and ``pen_sched`` use them as well. ``o_info.free`` reads as zero
after an ERASURES image.

The load and the save use the image CRC of interface section 11.5. A step is
linear in the register and in the beat, so the two shares are formed by two
``pen_xeng_crc128`` networks, one with the register input at zero and one with
the beat at zero. The beat of a step is registered, its share is formed and
registered, and the CRC register then takes the XOR of both shares. The
register is thus final two cycles after the last step, and a block that reads
it waits for that. The load steps the bitmap and body beats, then the four
header beats from its header register with the CRC field at zero. The save
steps the beats of step 1 as they are built, then the four header beats.

14.2 Load
---------

The load issues the header read (4 beats) and the generation word read
(1 beat) as two commands, one after the other. The header is held in a
``state_hdr_t`` register and the generation word in a ``gen_word_t``
register. The checks of interface section 11.7 on the header fields and the
generation word (17 compares, the 40-bit ones included) are registered before
they are combined in the next cycle. A failure ends the load with ``bad`` and
no further read. Otherwise the bitmaps and the body, ``2 w + body_beats``
beats, are read from ``state_in + 0x40`` in at most two commands, the first of
4,096 beats, and each beat passes the stages below.

=======  ==========================================================================
Stage    Work
=======  ==========================================================================
take     beat taken from the response queue of read port 4 into the beat
         register
CRC      one CRC step on the beat register, and the beat joins a four-beat
         queue (``pen_fifo``)
parse    invalid bitmap beat: one variable state word for each of its segments
         below n, one a cycle, with ``erased``, ``resolved`` and ``zero_vec``
         equal to the bit; open bitmap beat: none; body beat 0: the free column
         register; entry beat: four ``state_entry_t`` registers; vector beat:
         one vector write to ``pen_inact`` and the state word of its variable
=======  ==========================================================================

A beat is taken while the queue has room for it and for the beat in the beat
register, so beats pass at one a cycle while the parse stage keeps pace, and
the port holds them while an invalid bitmap beat is parsed for up to 128
cycles. The use of each beat follows from its position alone. After the
bitmaps and the free column beat, an entry beat is followed by the vector
beats of its entries, four or the body beats that are left, whichever is
fewer. The variable state word of an open variable is written when its
vector beat is parsed, after the invalid bitmap has written the same word,
with ``ordinal`` its rank in the open set and ``rec_index`` its
``state_slot_t``. For an ERASURES image the parse stage writes the invalid
bitmap words only. Variable state and vector writes leave through queues of
two entries, so the parse stage sees their room in registers and not the
ready inputs. The load ends once the header has passed the CRC, the parse
stage and both queues are empty, and the CRC register is final. A CRC that
differs from the header field then ends it with ``bad``.

14.3 Save
---------

The save writes the image in the three steps of interface section 11.8. The
beats of step 1 come from three walks of the variable state in index order
through the data-phase port of ``pen_peel``, with up to four reads
outstanding.

#. Invalid bitmap: bit v is ``erased`` and not written, written meaning
   determined with v below k or RESTORE_PARITY. The walk counts the invalid
   and open segments.
#. Open bitmap: bit v is ``erased`` and not determined.
#. Body: beat 0 holds the free columns. For each open variable v the
   vector at ``ordinal`` is read from ``pen_inact`` and reduced by
   ``pen_dense``, and its entry holds v and a ``state_slot_t``. Every four
   variables give an entry beat followed by their four vector beats, and the
   last group is padded with zero entries.

A segment is determined when its ``resolved`` bit is set. For an RS profile
the variable state has no ``resolved`` bit, because ``pen_gfinv`` decides,
and every erased segment counts as determined exactly when the inversion of
the last attempt ended with ``o_res.ok``, which is when it found a pivot in
every erased column. No erased segment counts as determined otherwise, also
when the last attempt did not start ``pen_gfinv`` (no segment erased, or only
parity segments erased without RESTORE_PARITY). ``pen_state`` follows this
with ``rs_solved``, a flag cleared by ``i_peel_start`` and loaded with
``i_gfinv_ok`` by ``i_gfinv_done``, because ``o_res`` of ``pen_gfinv`` holds
the result of an earlier job when the inversion does not run. The erased
count is not used, because a table that is not MDS can leave a column without
a pivot with fewer than n − k erasures, and ``pen_gfinv`` then ends the
inversion, so the job writes no erased segment.

The table below gives beat 0 and the slot of each entry for each kind of
state-in (``i_save_cmd.source``). They depend on that kind and never on the
opcode, because a RESUME from an ERASURES image runs its structure phase and
program as a DECODE does and leaves its variable state in the same form.

==============  ===============================  ==========================================
Source          Free columns (beat 0)            Slot of open variable v
==============  ===============================  ==========================================
STATE_NONE      ``o_free``                       ``QSLOT_NONE`` for a free inactive
                                                 variable (``inactive`` and
                                                 ``zero_vec``), ``QSLOT_A`` with
                                                 ``ordinal`` otherwise
STATE_ERASURES  ``o_free``                       as for ``STATE_NONE``
STATE_ELIM      ``o_free`` AND ``o_info.free``   ``state_slot_t`` of ``rec_index``, with
                                                 the other slot when the reduce result
                                                 has ``touched``
==============  ===============================  ==========================================

The ``free columns`` field of the header is the number of bits set in
beat 0. The free column vector is registered when the body walk starts.

A bitmap walk reads no further than the beat it is building, and reads for
the next beat wait until the full beat has been taken, a pause of a few
cycles a beat. The body walk passes each open variable through a queue of
four, issues its vector read only with room held for the response in a queue
of four vectors, and issues its reduction only with room held in the group
of four. Responses of ``pen_peel``, ``pen_inact`` and ``pen_dense`` have no
backpressure.

Each beat of step 1 passes the CRC step as it is built and enters a push
register, then a 16-beat write buffer (a ``pen_fifo`` of flops), and leaves
through a port register. A write command of up to 16 beats is presented when
16 beats are on chip, or when its step has built every beat, and only once
the beats of the command before have left, so the beats of a command follow
it without a gap and one command at a time owes beats. Step 1 starts at
``state_out + 0x40``. Once every write of step 1 has its response, the
header is formed with the counts, ``body_beats = 1 + u + ceil(u / 4)``
(0 for ERASURES), the generation (1 for ``STATE_NONE``, otherwise the loaded
generation plus one, with 1 in place of 0) and the fields of ``i_job`` and
``i_save_cmd``. Each of its four beats is registered before its CRC step,
with the CRC field zero, and the four are written as one burst at
``state_out`` with the CRC in place. Once that write has its response, the
generation word (generation, CRC and zeros) is written at the scratch base.
``o_done`` follows its response.

A clear uses the same path with one beat of zeros and one command at the
scratch base.

The figures below were measured by ``make test-state``, with the latency
jitter and backpressure of its memory model and about 85% readiness of the
neighbour ports. The images are random, so the open counts are those of the
cases named.

==========================  ======  =====  =========  ======
Case                        n       u      Operation  Cycles
==========================  ======  =====  =========  ======
``load_elim_n2048_u279``    2,048   279    load       2,990
``save_decode_elim_n2048``  2,048   116    save       7,440
``load_largest_image``      16,384  4,096  load       26,180
``save_largest_image``      16,384  4,096  save       60,656
``clear``                   64      0      clear      10
==========================  ======  =====  =========  ======

14.4 Errors, abort and reset
----------------------------

A read beat with ``bus_error`` or ``ecc_error``, or a write response with
``bus_error``, stops the operation: no further request is issued, the reads in
flight are drained and discarded, the writes in flight complete, and
``o_done`` reports the error. An uncorrectable word read from ``pen_peel`` or
``pen_inact`` during a save stops it in the same way with ``ecc_error``, and
the burst holding it is never presented. A save stopped in step 1 or 2 writes
no generation word. ``i_abort`` stops a load as an error does, without an
error flag, and a clear too: its beat is not presented if it has not been yet,
and otherwise ``o_done`` follows its response. It is never raised during a
save, because a job that saves has started its bitmap phase and counts as
completed. Reset clears every control register, and the contents of the write
buffer are not used after it.

A request that is already presented when a stop comes stays valid until it
is taken, as section 2.1 requires, and its beats or its response are then
awaited. The first cause of a stop decides the flags, and later error
responses are ignored. ``i_abort`` is taken from the cycle after the start
pulse. While a load drains, its queues are flushed, and the only variable
state or vector write that it presents is one presented before the stop.
While a save drains, the queues of its body are flushed once no vector read
or reduction made from them is still presented. ``o_done`` of a stopped
operation follows the last response of its requests, also the variable state,
vector and reduce responses of a save.

14.5 Ports
----------

The ports of ``pen_state`` are listed below.

==================  ====  ================  ==================================
Port                Dir   Type              Function
==================  ====  ================  ==================================
i_clk               in    logic             clock
i_rst_n             in    logic             reset
i_job               in    job_t             addresses, flags and shape
i_identity          in    [IDENT_W-1:0]     ``o_state_identity`` of
                                            ``pen_jobq``
i_abort             in    logic             section 2.5
i_clear             in    logic             start of a clear
i_load              in    logic             start of a load
i_save              in    logic             start of a save
i_save_cmd          in    state_save_cmd_t  kind, erased count and
                                            inactivations of the image,
                                            kind of state-in
i_peel_start        in    logic             ``o_peel_start`` of ``pen_jobq``,
                                            start of every structure phase
i_gfinv_done        in    logic             ``o_done`` and ``o_res.ok`` of
i_gfinv_ok          in    logic             ``pen_gfinv``
o_done              out   logic             end of any operation
o_res               out   state_res_t       ``bad``, ``bus_error``,
                                            ``ecc_error``
o_info              out   state_info_t      fields of the loaded image
o_rd_req_valid      out   logic             read port 4 of ``pen_axi``
o_rd_req            out   rd_req_t
i_rd_req_ready      in    logic
i_rd_rsp_valid      in    logic
i_rd_rsp            in    rd_rsp_t
o_rd_rsp_ready      out   logic
o_wr_req_valid      out   logic             write port 2 of ``pen_axi``
o_wr_req            out   wr_req_t
i_wr_req_ready      in    logic
o_wr_beat_valid     out   logic
o_wr_beat           out   wr_beat_t
i_wr_beat_ready     in    logic
i_wr_rsp_valid      in    logic
i_wr_rsp            in    wr_rsp_t
o_vs_wr_valid       out   logic             variable state writes of a load,
o_vs_wr_index       out   [IDX_W-1:0]       to ``pen_peel``
o_vs_wr             out   vstate_t
i_vs_wr_ready       in    logic
o_var_req_valid     out   logic             variable state reads of a save,
o_var_req           out   [IDX_W-1:0]       shared with ``pen_sched`` and
i_var_req_ready     in    logic             ``pen_gfinv``
i_var_rsp_valid     in    logic
i_var_rsp           in    vstate_t
i_var_rsp_ecc       in    logic
o_vw_valid          out   logic             vector writes of a load, to
o_vw_ordinal        out   [IORD_W-1:0]      ``pen_inact``
o_vw_vec            out   gf2_vec_t
i_vw_ready          in    logic
o_vr_valid          out   logic             vector reads of a save, shared
o_vr_ordinal        out   [IORD_W-1:0]      with ``pen_sched``
i_vr_ready          in    logic
i_vr_rsp_valid      in    logic
i_vr_rsp            in    gf2_vec_t
i_vr_rsp_ecc        in    logic
o_red_valid         out   logic             reduce port of ``pen_dense``
o_red_vec           out   gf2_vec_t
i_red_ready         in    logic
i_red_rsp_valid     in    logic
i_red_rsp           in    gf2_vec_t
i_red_touched       in    logic
i_free              in    gf2_vec_t         ``o_free`` of ``pen_dense``
==================  ====  ================  ==================================

``pen_top`` joins the variable state requests of ``pen_sched``,
``pen_gfinv`` and ``pen_state``, and the vector reads of ``pen_sched`` and
``pen_state``, by OR, as section 8.7 does for the row port, with the request
fields taken from the unit whose phase is running. Each unit drives its
valids low while it is not running. Two registers record that phase:
``gfinv_owns`` is set by ``o_gfinv_start`` and ``state_owns`` by
``o_state_save`` of ``pen_jobq``, and each start of ``pen_peel``,
``pen_gfinv``, ``pen_sched`` or an image write clears the other, or both for
``pen_peel`` and ``pen_sched``. The fields of ``pen_state`` are taken while
``state_owns`` is set, those of ``pen_gfinv`` while ``gfinv_owns`` is set,
and those of ``pen_sched`` otherwise. Every unit issues its first request at
least one cycle after its start, so the registers have changed by then.

14.6 Storage
------------

The unit holds the flops listed below and no RAM.

=========  ===============================================  ==================
Block      Storage                                          Bits
=========  ===============================================  ==================
pen_state  CRC, beat register, beat share, RS flag         32 + 128 + 32 + 1
load       header register, generation word                 512 + 128
load       beat register, beat queue (``pen_fifo``)         128 + 4 × 128
load       parse register, entry register, free columns     3 × 128
load       variable state and vector queues (``pen_fifo``)  2 × 46 + 2 × 140
save       bitmap beat, free columns, header beat           3 × 128
save       open variable and pending queues (``pen_fifo``)  4 × 41 + 8 × 41
save       vector queue (``pen_fifo``), group               4 × 128 + 4 × 160
save       push register, port register                     2 × 128
save       write buffer (``pen_fifo``)                      16 × 128
=========  ===============================================  ==================

14.7 Assertions
---------------

The concurrent assertions at the end of each module are listed below. Every
``pen_fifo`` carries its own, and the checker of ``formal/sva`` is bound into
each in the unit testbench.

================================  ==========  ====================================================
Assertion                         Module      Property
================================  ==========  ====================================================
a_one_operation                   pen_state   the load and the save are never busy together
a_start_when_idle                 pen_state   a start comes only while both blocks are idle, one at
                                              a time
a_one_done                        pen_state   the blocks never finish in the same cycle
a_no_step_over_init               pen_state   the CRC register is preset only when no step is in
                                              flight
a_crc_one_user                    pen_state   the blocks never step the CRC in the same cycle
a_rs_result_apart                 pen_state   a structure phase start or an inversion result
                                              never meets a save or the other
a_rsp_expected                    load        a read beat arrives only while beats are outstanding
a_req_held                        load        a read request holds until taken, unchanged
a_no_request_after_stop           load        no read request rises while the load drains
a_two_data_commands               load        the bitmaps and body need at most two commands
a_data_after_check                load        a bitmap or body read follows a header that passed
a_writes_in_data                  load        variable state and vector writes only while the
                                              bitmaps and body are parsed, or while the load
                                              drains
a_writes_held                     load        a variable state write holds until taken, unchanged
a_vectors_held                    load        a vector write holds until taken, unchanged
a_no_write_after_stop             load        while the load drains, a write is presented only if
                                              it was presented in the cycle before
a_bitmap_in_range                 load        invalid bitmap words only for segments below n
a_start_idle                      load, save  a start only while the block is idle
a_beat_counted                    load        no CRC step past the beats of the image
a_one_beat_source                 save        at most one source of step 1 beats is pending
a_no_command_at_start             save        no command while an address is being summed
a_no_abort_in_save                save        no ``i_abort`` during a save
a_clear_one_beat                  save        a clear presents one beat at the scratch base
a_clear_zero_beat                 save        the beat of a clear is zero
a_cmd_complete                    save        a command is presented with all its beats on chip
a_cmd_held                        save        a write command holds until taken, unchanged
a_var_req_held                    save        a variable state read holds until taken, unchanged
a_vr_held                         save        a vector read holds until taken, unchanged
a_red_held                        save        a reduction holds until taken, unchanged
a_beats_follow                    save        a write beat holds until taken, unchanged
a_header_after_body               save        the header command follows every body response
a_gen_after_header                save        the generation word command follows the header
                                              response
a_step_order                      save        the walks are followed by the last body bursts
a_no_command_after_stop           save        no command is presented after a stop
a_var_reads_bound                 save        at most four variable state reads outstanding
a_var_rsp_expected                save        a variable state response only for a read of the
                                              save
a_vr_rsp_room                     save        a vector response finds room in its queue
a_red_rsp_room                    save        a reduce result finds room in the group
a_owed_beats_held                 save        every beat owed to a taken command is on chip
a_result_has_entry                save        a reduce result has its open variable
a_response_expected               save        a write response only for a taken command
a_buf_push_room                   save        a built beat finds room in the buffer
================================  ==========  ====================================================

14.8 Timing
-----------

``pen_state`` was built alone at full size with ``make synth-pen_state
SYNTH_LIST=rtl/pen_state.f``, under ``syn/pen_top.sdc`` and its port budget
of 30% of the period on each side. The results are listed below.

=================================  ============
Figure                             Value
=================================  ============
estimated slack at 12.5 ns         1.321 ns
slack of the netlist               1.075 ns
area                               583,813 µm²
cells                              32,825
=================================  ============

The paths nearest the limit run from the response inputs of read port 4 to
the header register, and from the walk registers of the save to the write
buffer. The unit has not been laid out or proved equivalent.

In ``pen_top`` the ready and response valid of read port 4 are gated with
``i_rst_n``. The load therefore counts the beats it has issued and the beats
it has received in two counters, which the handshakes only enable, and no
beat count is added in the cycle of a handshake. ``make synth-layout`` of
``pen_top`` with ``pen_state`` in place gave a netlist slack of 0.369 ns at
12.5 ns, limited by ``pen_sched``, and the least slack of an endpoint in
``pen_state`` was 1.700 ns.

15 RAMs
=======

The RAMs at full capacity are listed below, before check bits.

=========================  ============  ==================  ===============
RAM                        Unit          Words × bits        Ports
=========================  ============  ==================  ===============
edge pool, column order    pen_codemem   65,536 × 16         1
edge pool, row order       pen_codemem   65,536 × 16         1
pointer pool               pen_codemem   32,768 × 17         1
variable state             pen_peel      16,384 × 32         1
check state                pen_peel      2 × 8,192 × 30      1 a bank
ripple queue and record    pen_peel      16,384 × 28         1
failed segments            pen_peel      16,384 × 1          1
coefficient vectors        pen_inact     4,096 × 128         1
recovery matrix            pen_gfinv     2,048 × 32          1 read, 1 write
symbol buffer              pen_xeng      4 × 256 × 128       1 read, 1 write
stripe state               pen_xeng      16,384 × 24         1
CRC value                  pen_xeng      16,384 × 32         1
reorder buffer             pen_axi       256 × 129           1 read, 1 write
check labels               pen_peel      16,384 × 32         1
=========================  ============  ==================  ===============

``pen_state`` adds no RAM. Its header register and its 16-beat write buffer
are flops. The pivot rows and transforms of ``pen_dense`` (128 × 256 bits) are
flops, as section 10 explains. So are the label arrays of ``pen_inact`` and
``pen_dense`` (128 × 32 bits each), which are updated on every column at once.
The elimination rows of ``pen_gfinv`` (32 × 64 bytes) are flops too, because
the recovery matrix build reads one column of X across every pivot row in each
cycle.
