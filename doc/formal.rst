.. ===========================================================================
.. formal.rst : formal proofs of the codec at small sizes
.. ===========================================================================

==========================
Peniche-FEC formal proofs
==========================

1 Method
========

Each property is written once, as a concurrent assertion of one expression,
in a checker module of ``formal/sva``. The checker holds the reference state
it needs (a model queue, the owner of each ID, the window of jobs) and sees
only the ports of its unit and, where an invariant needs them, a few of its
registers. It is bound into the unit by a bind file, so the same code runs in
the proofs and in every simulation that builds the unit.

A proof is a SymbiYosys task in ``formal/pen_<unit>.sby``. Its harness
(``formal/pen_<unit>_fv.sv``) drives the unit's inputs from free variables,
starts in reset and assumes the checker's neighbour rules, which the
simulations check as assertions (the ``e_`` properties). Restrictions that
only keep a proof small, such as a narrow address window, stay in the harness.
``formal.mk`` reads the RTL with its assertion section cut off, because the
proof tools take no implication, and keeps the checkers.

A full proof holds for every reachable state. It is found either by
k-induction (``smtbmc`` at a depth of 2), where the checker states
enough invariants of the unit (the ``h_`` properties) for the properties to
be inductive, or by property directed reachability (``abc pdr``). A bounded
proof holds for every input sequence of the stated number of cycles from
reset (``abc bmc3``). A cover task passes when every cover statement is
reached within its depth. Every task has a time limit of 1,800 seconds, and
a task that ends without a verdict counts as a failure. The limit was raised
from 480 seconds after ``sched.bmc`` and ``secded.w128`` reached it on a
loaded machine (section 2), because CI runs the proofs beside the mutants.

sby runs ``abc pdr`` with its anytime schedule, which gives each property of
a task a slice of wall-clock time in turn and goes on to the next one when
the slice runs out. The search of a task with several properties, and so its
run time, therefore changes from run to run and grows with the load of the
machine. k-induction takes the same steps in every run, and its time changes
only with the share of the processor it gets.

The job queue is proved with its fetch, record and coding job units cut free,
so their outputs are constrained only by the neighbour rules of the checker.
Those rules are the units' own contracts, and the simulations check them on
the real units. The exec tasks of the job queue keep the coding job unit
(``pen_jobq_exec``) and cut free only the fetch and record units, so the
rules of the coding job are proved on the unit itself. ``jobq.c2_exec`` and
its cover task leave out record write errors, so the queue never halts, and
``jobq.c2_exec_halt`` allows them. Both are proved by k-induction with
invariants of the unit's registers that the harness states.

The block slot rule of the data-phase program is proved on its generator of
binary operations (``pen_sched_gen``), whose output ``pen_sched`` passes on
for every binary job. That harness drives the token and variable state
inputs that the walk feeds in the unit, and applies the checker of
``pen_sched`` to the generator's output. A phase closes there when its END
is taken. The same checker is also run on the whole unit, with its walk, FIFOs
and RS program and every response port driven by the harness, for a bounded
number of cycles.

2 Proofs
========

The proofs run by ``make formal`` are listed in the table below. Sizes are
the parameters of the unit in the proof. Times are the wall-clock seconds of
one run of ``make formal NPROC=2`` on commit ``c35f27f``, the RTL with
errors-and-erasures decoding for binary and RS profiles, on the shared 8-core
build machine while ``make coverage`` and the builds and tests of other
worktrees ran beside it (load average 13 to 30). On the release RTL, the formal stage of ``.ci/run`` ran while layouts,
synthesis and the mutant stage loaded the machine, and
``axi_rd_issue.prove_split`` reached its limit of 480 seconds there, after
483 seconds, when it was still proved by ``abc pdr``.

========================  ==================  ==================  ==========  ============
Task                      Unit and size       Kind                Engine      Time
========================  ==================  ==================  ==========  ============
secded.w16 to w40         pen_secded_dec      full                pdr         20 to 68 s
                          WIDTH 16, 17, 22,
                          28, 29, 32, 40
secded.w128, w129         pen_secded_dec      full                pdr         TIMEOUT and
                          WIDTH 128, 129                                      432 s
fifo.d1 to d32            pen_fifo DEPTH 1,   full, induction     smtbmc      8 to 38 s
                          2, 3, 4, 5, 6, 8,
                          16, 32, WIDTH 2
axi_rd_issue.prove_id     pen_axi_rd_issue    full                pdr         50 s
axi_rd_issue.prove_ar     pen_axi_rd_issue    full                pdr         19 s
axi_rd_issue.prove_split  pen_axi_rd_issue    full, induction     smtbmc      18 s
axi_rd_issue.prove_cap    pen_axi_rd_issue    full, induction     smtbmc      183 s
                          (16 IDs, 4 a side
                          requester)
axi_wr.prove              pen_axi_wr          full                pdr         79 s
axi_wr.bmc                pen_axi_wr          bounded, 10 cycles  bmc3        99 s
axi_rd.bmc                pen_axi             bounded, 11 cycles  bmc3        161 s
xeng_fence.d2             pen_xeng_fence      full                pdr         74 s
                          DEPTH 2
xeng_fence.d4_bmc         pen_xeng_fence      bounded, 12 cycles  bmc3        102 s
                          DEPTH 4
jobq.c2, jobq.c4          pen_jobq with 2     full, induction     smtbmc      9 and 18 s
                          or 4 contexts,
                          narrow widths
jobq.c8                   pen_jobq as built   full, induction     smtbmc      65 s
                          (8 contexts)
jobq.c2_exec              pen_jobq with       full, induction     smtbmc      17 s
                          ``pen_jobq_exec``,
                          2 contexts, no
                          record write error
jobq.c2_exec_halt         as ``c2_exec``,     full, induction     smtbmc      17 s
                          with record write
                          errors
sched.gen                 pen_sched_gen,      full, induction     smtbmc      70 s
                          sizes of section 3  at depth 9
sched.bmc                 pen_sched, sizes    bounded, 15 cycles  smtbmc      TIMEOUT
                          of section 3
========================  ==================  ==================  ==========  ============

Two tasks ended without a verdict in this run, so the target failed with
41 of 43 tasks passed. ``secded.w128`` reached its limit of 480 seconds
(``DONE (TIMEOUT, rc=8)``, engine ``abc pdr`` with no status), and run again
alone by its result target, with the load average near 33, it passed in 273
seconds. ``sched.bmc`` reached its limit while it checked the last of its 15
steps (``Checking assertions in step 14..``, then ``DONE (TIMEOUT,
rc=8)``). Run again alone it reached step 14 after 346 seconds and timed out
once more. With the limit raised to 3,000 seconds in a copy of
``pen_sched.sby`` and nothing else changed, it passed in 936 seconds (305
seconds of processor time). Both tasks count as failures of the target run,
because the limit is part of the task. The same tasks passed in 108 and 154
seconds in the earlier run on a less loaded machine.

The limit of every task was then raised to 1,800 seconds. On the final RTL
of errors-and-erasures decoding (commit ``c559d92``, with the address sums of
the RS program changed for timing), one run of ``make formal NPROC=3`` in a
clean clone, beside the top-level tests and mutants of ``.ci/run``, passed
all 43 tasks. The longest were ``sched.bmc`` (279 s), ``axi_rd.cover``
(243 s), ``axi_rd_issue.cover`` (127 s), ``secded.w128`` (123 s) and
``secded.w129`` (112 s).

After ``h_ctx_opcode`` and ``p_load_earlier_coding`` were added to the job
queue checker (commit ``ed647b3``, with the RTL unchanged), the seven job
queue tasks were run again by their result targets and passed in 8 to 57
seconds. The other tasks were not run again on that commit.

The loader sample checker ``pen_jobq_load_sva`` was then added to the job
queue harness, together with the JOB_STATUS fields of ``pen_jobq``. The
seven job queue tasks were run again by their result targets
(``build/formal/jobq.<task>.result``, three at a time) and passed in 3 to 19
seconds, ``jobq.c8`` being the longest. The other tasks were not run again.
As a control, a copy of the harness that assumes only that the loader is
neither ready nor done in its check state, without the accepted request,
fails ``jobq.c2`` at the induction step on ``e_load_check_in_load`` and
``p_load_check_wait``.

On commit ``43c7769``, the RTL with type-II hybrid ARQ and its repairs, the
formal stage of a whole ``.ci/run`` in a clean clone (eight jobs, beside the
top-level tests) passed all 46 tasks. The longest were ``sched.bmc``
(466 s), ``state.bmc_clean`` (384 s), ``state.bmc`` (355 s),
``axi_rd.cover`` (271 s) and ``secded.w128`` (180 s).

The rule of CHECK decoding that an attempt whose residual check failed is
followed by no commit, no write to a block slot and no COMPLETE or PARTIAL
record is proved by the tasks below. Each property is a concurrent assertion
of ``formal/sva``, bound into the top-level testbench as well (section 4).

==========================  ======================  ======================  =====================
Property                    Rule                    Task and kind           Jobs
==========================  ======================  ======================  =====================
``e_check_no_commit``       no commit phase after   ``jobq.c2_exec``,       binary and RS
(``pen_jobq_sva``)          a data phase with a     ``jobq.c2_exec_halt``,
                            failing residual check  induction at depth 2
``e_check_outcome``         the coding job ends     as above                binary and RS
(``pen_jobq_sva``)          neither COMPLETE nor
                            PARTIAL after it
``p_check_record``          no COMPLETE or PARTIAL  the exec tasks, and     binary and RS
(``pen_jobq_sva``)          record for the job      ``jobq.c2``, ``c4``,
                                                    ``c8`` with the coding
                                                    job's contract,
                                                    induction at depth 2
``p_check_copy_commit``,    a CHECK job writes      ``sched.gen``,          binary. RS jobs are
``p_check_store_scratch``   block slots only by     induction at depth 9,   checked in simulation
(``pen_sched_sva``)         the COPY of its         and ``sched.bmc``,      only
                            commit, and every       bounded at 15 cycles
                            STORE lies in scratch   (passed only with a
                                                    longer limit)
==========================  ======================  ======================  =====================

In ``jobq.c2``, ``c4`` and ``c8`` the coding job unit is cut free, and
``e_check_no_commit`` and ``e_check_outcome`` are assumed as its contract.
In the exec tasks the unit is kept and both are proved on it. The RTL of
``pen_jobq_exec`` also holds ``a_no_commit_after_check_error`` in its
assertion section, which runs in simulation only.

The exec tasks and ``sched.gen`` are proved with invariants of the units'
registers that their harnesses state (the harness table below).
``sched.gen`` runs its induction at a depth of 9 instead of 2, so that its
base case also searches 9 cycles from reset, deep enough to reach a STORE of
a short last stripe (the cover task reaches it at cycle 8).

On the release RTL ``axi_rd_issue.prove_split`` was proved by ``abc pdr``,
and its run time swung because of the anytime schedule of section 1. Five
runs on a nearly idle machine took 7 to 15 seconds and 14,061 to 29,589 SAT
calls. Ten runs beside 16 busy loops (load average 18
to 27) took 42 to 239 seconds and 18,149 to 35,649 calls, and an eleventh
reached the limit after 484 seconds with 68 seconds of processor time, as in
``.ci/run``. Without the schedule, pdr made the same 13,421 calls in every
run, about 8 seconds of processor time. The task is now proved by
k-induction at a depth of 2 (``smtbmc`` with yices), with two invariants of
the checker: ``h_split_busy`` (the unit's busy flags of the requesters are
the checker's) and ``h_split_cmd`` (for a busy requester the unit's next
beat address and beats left are the checker's, and some beats are left).
The properties are those of the earlier proof, and the time of its row in
the table above is the range below. Each of 22 timed runs took 1.9 to 2.9
seconds of processor time. Their wall-clock times, and that of the task in
one ``make formal`` run, were these:

===============================================  ====  ==============
Load                                             Runs  Wall-clock
===============================================  ====  ==============
other builds on the machine (load average 6.5)   5     1.9 to 2.2 s
beside ``make test-top TOP_JOBS=6`` (12 to 13)   5     4.8 to 8.8 s
beside 16 busy loops (9 to 24)                   6     7.6 to 28 s
beside ``make test-top`` and 16 busy loops       6     17 to 25 s
(22 to 27)
``make formal NPROC=3`` beside the top-level     1     3 s
tests (12 to 16)
===============================================  ====  ==============

Its longest time under load, 28 seconds, was well inside the limit of
480 seconds that the tasks had then. The ``make formal NPROC=3`` run of the last row passed all 36 tasks
in 5 min 30 s.

The properties of each checker are listed in the table below, by group.

====================  ==========================================================
Checker               Properties
====================  ==========================================================
pen_fifo_sva          ``o_valid``, ``o_empty``, ``o_full`` and ``o_free`` match
                      the reference count. The head equals the head of a model
                      queue, so no entry is lost, duplicated or reordered,
                      across flush. Helpers: count, pointers and every live
                      entry of the storage against the model
pen_axi_rd_issue_sva  IDs: an ID is granted only when free and goes out on AR
                      only once while outstanding, the unit is busy while it
                      owns an ID. Cap: each side requester owns at most
                      ``RD_SIDE_IDS`` IDs. Split: each command is cut into
                      bursts of 1 to 16 beats that cover its beats once, in
                      address order, with ``last`` on the final burst, and AR
                      carries the granted burst. Helpers: the command
                      registers of each busy requester against the reference
                      state. AR: valid and payload hold under backpressure,
                      no burst crosses 4 KiB
pen_axi_wr_sva        AW IDs 0 to 7, never one with a response pending, AW and W
                      valid and payload hold under backpressure, bursts of at
                      most 64 beats within 4 KiB, W only after its AW, WLAST on
                      the last beat of each burst only, one response pulse at a
                      time and none without an open command, busy while an ID is
                      owned
pen_xeng_fence_sva    a read or a write overlapping an outstanding write is held
                      until that write's last response, ``o_empty`` exactly when
                      no response is due
pen_jobq_sva          window: contexts, pointers and free contexts match the
                      window of posted jobs. Once: a job is dispatched only
                      after its descriptor arrived, starts at most once, never
                      after its outcome is fixed, and ends exactly once, one
                      coding job and one load at a time. While a load runs,
                      every queued or running job posted before it is a
                      DECODE or ENCODE (``p_load_earlier_coding``), so only
                      coding jobs reserve another slot's ranges for the load.
                      Records: written in posting order, each for a job whose
                      outcome is fixed, with that job's sequence number, tag,
                      opcode and outcome, and
                      with a cycle count equal to that of a plain 32-bit counter
                      since dispatch. The proof starts from any counter value,
                      so it covers the carry between the counter's halves. A
                      CHECK decode of an RS slot ends BAD_DESCRIPTOR at dispatch
                      without running. ABORT: dispatch is held in the evaluation
                      cycle. A queued target ends ABORTED without running, a
                      running coding job is stopped with ABORTED, a running load
                      gets its abort, and the ABORT ends COMPLETE when it found
                      its target and NOT_FOUND otherwise (a target already
                      completed, in its bitmap phase, finishing in that cycle or
                      never fetched). CHECK: after a data phase that reported a
                      failing residual check, and until the structure phase of
                      the next attempt starts, the coding job starts no commit
                      phase and ends neither COMPLETE nor PARTIAL, and the
                      job's record is neither (``e_check_no_commit``,
                      ``e_check_outcome``, ``p_check_record``). A job that ends
                      in the halt after a record write error is excepted,
                      because it gets no record
pen_jobq_load_sva     the loader samples the slot busy vector (its check
                      state) only after its request was accepted and before
                      its done (``e_load_check_in_load``), and in those cycles
                      ``pen_jobq`` waits for the load (``p_load_check_wait``),
                      so ``p_load_earlier_coding`` holds whenever the vector
                      is sampled. Helper: the open request is the load wait
                      state of ``pen_jobq`` (``h_load_open``)
pen_sched_sva         block slots of a CHECK job: every STORE of any phase lies
                      inside the scratch area, from ``scratch_base`` to
                      ``scratch_base + scratch_slots * stride``, start and end
                      beat included, and COPY is made only in the commit phase
                      (``p_check_store_scratch``, ``p_check_copy_commit``). No
                      operation is offered outside a phase (``p_op_open``).
                      The job and phase are those of the phase's start
====================  ==========================================================

The properties below are stated only in the harnesses, because each needs a
data pattern, a model or registers that exist only in the proof.

=================  ==========================================================
Harness            Properties
=================  ==========================================================
pen_secded_fv      clean word: data out, no flag. Single error at any code
                   bit: data corrected, ``o_ce`` only. Double error:
                   ``o_ue`` only. They need an encoder to inject errors into
                   a valid code word
pen_axi_wr_fv      W data and strobes of every beat equal those of the
                   requester's beat, which the harness makes the beat address
pen_axi_rd_fv      every beat of every command is delivered to its
                   requester once, in address order, with its own error flag
                   and ``last`` on the final beat, while memory returns IDs
                   in any order and interleaved (memory returns the address
                   as data). RREADY is high, and the unit is idle only when
                   nothing is outstanding
pen_jobq_fv        invariants of the registers of ``pen_jobq_exec`` (state,
                   stop, outcome, open phases and CHECK flag) and of the
                   queue's halt against the checker (``h_exec_state``,
                   ``h_exec_stop``, ``h_exec_peel``, ``h_exec_sched``,
                   ``h_exec_check``). They make the exec tasks inductive and
                   read registers that the other job queue tasks cut away.
                   In the exec tasks a data or location phase that ends
                   stopped or failed is followed by the writing pass of the
                   bitmap with ``failed`` set and ``unknown`` clear, so that
                   the failed segments are listed (``h_stop_known_set``)
pen_sched_gen_fv   invariants of the generator's registers: no operation or
                   pending close outside a phase, exactly one END in the
                   pipeline after the walk's END, an open entry of the data
                   phase homed in scratch below ``erased + rank`` on a stripe
                   of the segment, and a STORE in the request or product
                   stage homed in scratch, inside its segment and with the
                   product of its slot and the stride (``h_gen_open``,
                   ``h_gen_end``, ``h_gen_end_last``, ``h_gen_end_seen``,
                   ``h_gen_entry``, ``h_gen_close``, ``h_gen_req``,
                   ``h_gen_mul``, ``h_gen_copy``)
=================  ==========================================================

The cover tasks below are run by the same target and reach every statement.
In the run of the table above they passed in 2 to 359 seconds each.

===================  ======================================================
Task                 States reached
===================  ======================================================
fifo.d5_cover        full FIFO pushed and popped together, pointer wrap
axi_rd_issue.cover   a burst cut short by 4 KiB, all 16 read IDs issued,
                     two side requesters at their cap
axi_rd.cover         a command completed on one port while another port
                     has two commands in flight, and a beat taken on one
                     port while another port holds its ready low
axi_wr.cover         all 8 write IDs outstanding, an error response
xeng_fence.d4_cover  a range held and later released while writes remain
jobq.c4_cover        ABORT of a queued, a running coding and a running load
                     target, an ABORT that finds nothing, a full window
                     after the sequence numbers wrapped
jobq.c2_exec_cover   a failing residual check followed by location and a
                     commit, by ERRORS_DETECTED and its record, and by an
                     attempt without residual checks, and a data or location
                     phase ended by a stop, with ``pen_jobq_exec`` kept
sched.gen_cover      a STORE of the data phase, one of a short last stripe
                     and a COPY of the commit, at the generator
sched.cover          a STORE of the data phase and a COPY of the commit of a
                     CHECK job, at the unit's output
===================  ======================================================

State images of type-II hybrid ARQ are checked by ``pen_state_sva``, bound
into ``pen_state``. It keeps a model queue of the beats that the save builds,
each tagged with its step (bitmaps and body, header, generation word), and
model queues of the image beats that a load reads, one for each of their
consumers (the CRC, the variable state writes and the vector writes). It
decodes the use of each read beat from its position and the header, as
interface section 11.5 lays the image out, and evaluates the header checks
of interface section 11.7 itself. Besides the ports it reads the CRC
register, its steps and the beat pushed into the write buffer of
``pen_state_save``. The properties are listed in the table below.

=============================  ==============================================  ====================
Property                       Rule                                            Item
=============================  ==============================================  ====================
``p_save_beat_data``,          every written beat is the oldest built beat     nothing lost,
``p_save_beat_addr``,          not yet written, at the address of its place    duplicated or
``p_save_gen_single``          in its step (``state_out + 0x40`` on for the    reordered (save)
                               bitmaps and body, ``state_out`` for the
                               header, the scratch base for the generation
                               word), with LAST on the last beat of its
                               command, and one generation word
``p_save_cmd_built``,          a command is presented with all its beats       as above
``p_save_beat_cmd``,           built and none owed, every beat belongs to a
``p_save_done_written``,       command, and a save or clear without error
``p_save_done_settled``        ends with every built beat written
``p_save_body_crc``,           step 1 beats pass the CRC as they are built,    as above
``p_save_hcrc_alone``,         the header passes it alone, is written as it
``p_save_header_beat``,        passed with the final CRC in place, the
``p_save_gen_once``,           generation word carries the header's
``p_save_image_length``        generation and CRC (zero for a clear), and the
                               image length matches its body beats field
``p_save_header_after_body``   the header command waits for the response of    step order
                               every earlier write, after no error
``p_save_gen_after_header``    the generation word command waits for the       step order
                               response of the header and of every earlier
                               write, after no error
``p_no_write_state_in``        no write of a RESUME overlaps the 86,096 bytes  state-in kept
                               from state-in
``p_load_read_order``          the header, the generation word, then the       nothing lost,
                               bitmaps and body in address order, and these    duplicated or
                               only after a header that passed                 reordered (load)
``p_load_crc_beat``,           every data beat reaches the CRC once, in        as above
``p_crc_preset``,              order, then the four header beats with the CRC
``p_crc_preset_once``          field zero, after one preset
``p_load_vs_write``,           one variable state word for each invalid        as above
``p_load_vw_write``            bitmap bit below n and for the variable of
                               each vector beat, and one vector write for
                               each vector beat, in order, with the fields of
                               units section 14.2
``p_load_write_after_check``   no variable state or vector write before the    CRC and header
                               header and generation word have passed, and     checks
                               after a stop none but one still presented
                               from before it
``p_load_clean_done``          a load ends without ``bad`` or an error only    CRC and header
                               after every beat was delivered and the CRC      checks
                               register, compared in the cycle before, equals
                               the header field
``p_load_bad_done``,           ``bad`` only for a failed header check or a     CRC and header
``p_load_header_bad``          CRC that differs, and always for the first      checks
=============================  ==============================================  ====================

The table below gives the tasks of ``formal/pen_state.sby``. The harness
(``pen_state_fv.sv``) drives every input of the unit, limits n to 4, so each
bitmap is one beat, and keeps state-out and the generation word apart from
the area of state-in for a RESUME, as the descriptor check of ``pen_jobq``
does. Times are those of one run of the three tasks through their result
targets on commit ``3f70a96``, three at a time, on the shared build machine.

===================  ====================  ===================  ==========  ==========
Task                 Restriction           Kind                 Engine      Time
===================  ====================  ===================  ==========  ==========
``state.bmc``        none                  bounded, 14 cycles   bmc3        109 s
``state.bmc_clean``  no clear after a      bounded, 14 cycles   bmc3        115 s
                     save stopped by an
                     error
``state.cover``      none                  cover, 14 cycles     smtbmc      11 s
===================  ====================  ===================  ==========  ==========

``state.bmc`` found that a clear after a save that an error stopped while a
bitmap beat was assembled wrote that beat (``p_save_gen_once`` at step 8).
``pen_state_save`` now empties the bitmap assembly and the group of every
operation, clear or save, at its start, and ``state.bmc`` passes.
``state.bmc_clean`` leaves the sequence out and is kept as the run without it.

The depth is small. Each cycle adds about 64,000 variables of the 128-bit
datapath, and bmc3 took about 35 seconds for the last step. A clear ends by cycle 5
and a load whose header fails by cycle 11, and the cover task reaches both
and the first bitmap beat of a save. A whole save, its header and
generation word, and the vector writes of a load come later than cycle 14,
so their properties are checked there only in simulation. The checker is
bound into ``make test-state``, whose 278 cases passed with it, and into
the top-level testbench.

3 Environment
=============

The assumptions of each harness are the rules of the unit's neighbours, which
the checker states as ``e_`` assertions, plus the limits below.

* Requesters keep valid and payload until ready, and send commands of 1 to
  4,097 read beats or 1 to 64 write beats at 16-byte aligned addresses.
* The read harness of ``pen_axi`` allows two commands in flight a port. The
  write harness gives a port a new command only when the beats of the
  previous one have been taken.
* Memory returns read beats only for IDs whose burst has been issued and not
  completed, with RLAST on the burst's final beat, and a write response only
  for an ID whose data is complete. A read beat carries its own address as
  data, and odd addresses can carry an error response.
* The fence harness allocates only when the fence is neither full nor hit,
  with 1 to 3 write commands an entry, and draws ranges from a 32-byte
  window.
* The job queue is proved as built (8 contexts, 16-bit sequence numbers and
  tags) and, in short tasks, with 2 or 4 contexts, 5-bit sequence numbers
  and 3-bit tags. Its fetch reserves only free contexts and
  fills them in order, never in the cycle after an ABORT, and queues CHECK
  only on a DECODE. Its coding job ends with the outcome of the first stop
  it was given, its loader answers an abort with ABORTED, and its record
  writer completes only a presented record. In the exec tasks ``pen_peel``
  and ``pen_sched`` answer each start with one done, never in the cycle of
  the start. ``pen_gfinv``'s done is a free input, which covers every answer
  of the RS inversion and of RS location.
* Both harnesses of the data-phase program start a phase only after the
  previous one has ended and hold its job and inputs for the phase. Every
  job is a binary CHECK DECODE whose scratch area passed the job queue's
  check (``erased + rank`` slots at most) and ends within the 40-bit
  address space, with segments of 16 to 512 bytes in whole beats and a
  stride of at least the segment size.
* The generator harness also limits the stride to 1,024 bytes and the
  scratch area to 8 slots, so that the products of the address arithmetic
  stay small for the solver. Its walk sends the head of an entry before the
  entry's members, nothing after the END, stripes of the segment only and
  syndromes below the rank, and reads the variable state of every entry
  target, whose ordinal is below the erased count.
* The unit harness allows up to 4 erased segments, rank and inactivations up
  to 2, and up to 4 record entries and residual checks, with record entries
  and inactivations not above the erased count. Read responses come only for
  reads in flight, and every ordinal is below the erased count or 0.
* ``pen_axi`` is proved with its reorder buffer on the simulation models of
  the SRAM macros (``dv/models``), with no bit errors injected.

A FIFO of any width is covered by the proofs at width 2. The pointer and
count logic does not depend on WIDTH, and each data bit is written and read
by the same pointers, so an entry lost, duplicated or reordered at any width
is one at width 2 too. The proofs cover every DEPTH instantiated in the
design (2, 4, 6, 8, 16 and 32) and 1, 3 and 5 besides.

4 Simulation
============

The bind files of ``formal/sva`` are compiled into the top-level testbench
(``formal/sva/sva.f`` in ``dv/top/top.mk``) and into the unit testbenches of
the units that contain the checked modules, as the table below shows. Every
checker assertion, neighbour rules and invariants included, then runs in
``make test``.

====================  =======================================================
Checker               Simulations
====================  =======================================================
pen_fifo_sva          top level, ``test-axi``, ``test-xeng``, ``test-peel``,
                      ``test-gfinv``
pen_axi_rd_issue_sva  top level, ``test-axi``
pen_axi_wr_sva        top level, ``test-axi``
pen_xeng_fence_sva    top level, ``test-xeng``. The simulation follows each
                      write in turn, the proof any one write
pen_jobq_sva          top level
pen_jobq_load_sva     top level, bound into ``pen_top``, where it reads the
                      check state of the loader and the load state of
                      ``pen_jobq`` by hierarchical names. The job queue
                      harness instantiates it itself, with the check state a
                      free input
pen_sched_sva         top level
pen_state_sva         top level, ``test-state``
====================  =======================================================

A fault planted in a copy of the RTL, an ABORT reporting NOT_FOUND when it
found its target and COMPLETE when it did not, made ``h_ctx_job`` of the job
queue checker fail and stop the top-level test ``abort_queued`` (seed 1).

The faults below were planted in copies of the RTL to show that the CHECK
properties fail when the rule is broken. They are deliberate test faults and
are not part of the design.

=====  ==================================  =======================  ==============================
Fault  Change                              Run                      Result
=====  ==================================  =======================  ==============================
1      ``pen_jobq_exec``: a failing        ``jobq.c2_exec``         fails, induction step on
       residual check ignored, so the                               ``e_check_no_commit`` and
       commit phase follows                                         ``h_exec_check`` (4 s)
2      ``pen_jobq_exec``: PARTIAL in       ``jobq.c2_exec``         fails, induction step on
       place of ERRORS_DETECTED at the                              ``h_exec_check`` (4 s)
       retry limit
3      ``pen_jobq_exec``: the halt         ``jobq.c2_exec_halt``    fails, induction step on
       branches without the stop's                                  ``e_exec_stop_outcome`` and
       outcome (the RTL before the fix)                             ``h_exec_stop`` (5 s)
4      ``pen_sched_gen``: a written        ``sched.gen``            fails, trace from reset on
       variable of a CHECK job without                              ``h_gen_entry`` at step 4
       TRAILERS homed in its segment                                (5 s)
4      as above                            top level,               ``p_check_store_scratch``
                                           ``check_one_peel`` and   stops the tests at cycles
                                           ``check_ee1`` (seed 1)   2,291 and 4,419
5      ``pen_sched_gen``: a full stripe    ``sched.gen``            fails, trace from reset on
       stored on a short last stripe                                ``h_gen_req`` at step 6 (6 s)
=====  ==================================  =======================  ==============================

The first three reach the checker only after a whole structure and data
phase, deeper than the base case of the exec tasks, so they fail at the
induction step and give no trace from reset.

5 Limits
========

The following are not proved, or are proved only in part.

* The read path of ``pen_axi`` and the W beat order and responses of
  ``pen_axi_wr`` are bounded at 11 and 10 cycles, which covers the first
  bursts after reset but not the reuse of every ID. A full proof (``abc
  pdr``) of either did not finish within the time limit, and their checkers
  do not yet state the invariants of the units' registers that k-induction
  would need.
* ``pen_xeng_fence`` is proved in full at DEPTH 2 only, and bounded at 12
  cycles at DEPTH 4.
* The fetch and record units of ``pen_jobq`` are proved only through their
  contracts, which the simulations check. So is the loader's rule
  ``e_load_check_in_load``, and that the check state is the only state in
  which the loader reads the slot busy vector is read from the RTL. The coding job unit is proved on
  the unit itself with 2 contexts only (``jobq.c2_exec`` and
  ``jobq.c2_exec_halt``), for CHECK jobs on binary and RS profiles. No property states that every job is
  eventually recorded, which is a liveness property.
* The block slot rule of CHECK jobs is proved in full on ``pen_sched_gen``
  only, at the small sizes of section 3. On the whole of ``pen_sched`` it is
  bounded at 15 cycles from reset, and the first STORE of a data phase is
  reached at cycle 13, so the bound covers the first operations of a phase
  only. A run with a bound of 20 cycles checked cycle 15 in about 4
  minutes and had not finished cycle 16 after 5 more, so it was stopped.
  RS jobs are left out of both tasks, so the RS program (``pen_sched_rs``)
  is checked against the rule in simulation only. That ``pen_sched`` passes
  the generator's operations unchanged for a binary job is read from the RTL
  and not proved.
* No property states that a requester holding its response ready low leaves
  the others' beats flowing. The read path harness only covers that case,
  and the unit testbench measures it (``rd_side_stalled`` and
  ``rd_side_throttled`` in ``make test-axi``).
* The limit of 16 reads and 8 writes outstanding follows from the ID ranges
  and exclusive ownership above, and has no property of its own.
* The properties of section 2 that are stated only in the harnesses have no
  twin in simulation. There the unit and top-level testbenches check the
  delivered data against their own models instead.
* ``pen_state`` is checked to 14 cycles from reset only (section 2), so a
  whole save and the vector writes of a load are checked in simulation
  only. No task proves its properties in full, because the checker states
  no invariants of the unit's registers for k-induction.
* The rule that nothing of a RESUME is written before the image CRC has
  passed holds at ``pen_top`` and not at ``pen_state``: the load writes the
  variable state of ``pen_peel`` and the vectors of ``pen_inact`` as the
  beats arrive, before the CRC compare (units section 14.2). At the unit the
  tasks check that none is written for a header that failed, that a load
  ends without ``bad`` only after the CRC compare, and that ``bad`` follows
  a failed compare. That ``pen_jobq`` starts no segment or image write of
  the job before ``o_done`` of a load without ``bad`` or an error, and that
  the variable state written is discarded after ``bad``, is not proved and
  has no checker.
* The rule of the RESUME program that it writes only the other slot of an
  open variable and temporaries from 2E (``pen_sched_resume``) is not
  proved. It is stated in the RTL as ``a_store_not_named`` and
  ``a_copy_not_named``, which run in simulation only.
* ``p_no_write_state_in`` follows in the harness from the descriptor rule
  it assumes. It states the rule on its own for the top-level simulations,
  where the descriptors come from the tests.

6 Running
=========

``make formal`` first copies the sources into ``build/formal/src``, cutting
off each RTL file's assertion section, then runs every task in parallel into
``build/formal``. It prints one line a task with its status and wall-clock
seconds, and ends with ``N passed, M failed``. It fails when any task ends
with a status other than PASS. The run of the table of section 2 passed 41
of 43 tasks in 34 min 8 s, with 14 min 43 s of user time, and failed. A
single task runs as ``sby -f pen_<unit>.sby <task>`` in ``build/formal``
after ``make -f formal/formal.mk formal-src``, with ``TMPDIR`` set to a short
path. Its result target, ``build/formal/<file>.<task>.result``, runs it the
same way as the whole target once the old result file is removed.
