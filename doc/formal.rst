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
reached within its depth. Every task has a time limit of 480 seconds, and a
task that ends without a verdict counts as a failure.

sby runs ``abc pdr`` with its anytime schedule, which gives each property of
a task a slice of wall-clock time in turn and goes on to the next one when
the slice runs out. The search of a task with several properties, and so its
run time, therefore changes from run to run and grows with the load of the
machine. k-induction takes the same steps in every run, and its time changes
only with the share of the processor it gets.

The job queue is proved with its fetch, record and coding job units cut free,
so their outputs are constrained only by the neighbour rules of the checker.
Those rules are the units' own contracts, and the simulations check them on
the real units.

2 Proofs
========

The proofs run by ``make formal`` are listed in the table below. Sizes are
the parameters of the unit in the proof. Times are the wall-clock seconds of
one run of ``make formal NPROC=3`` on the shared 8-core build machine while
it carried a load of 30 to 45 other processes, so they are several times
those of an idle machine. In that run ``secded.w128`` and ``secded.w129``
reached the time limit. On the release RTL, the formal stage of ``.ci/run``
ran while layouts, synthesis and the mutant stage loaded the machine, and
``axi_rd_issue.prove_split`` reached its limit of 480 seconds there, after
483 seconds. A second run of ``make formal NPROC=3`` on the same clean clone,
beside two layouts, proved all 36 tasks in 213 seconds, with
``axi_rd_issue.prove_split`` at 14 seconds, ``secded.w128`` and
``secded.w129`` at 60 and 61 seconds and the fifo tasks at 2 to 6 seconds
each.

========================  ==================  ==================  ==========  ============
Task                      Unit and size       Kind                Engine      Time
========================  ==================  ==================  ==========  ============
secded.w16 to w40         pen_secded_dec      full                pdr         79 to 218 s
                          WIDTH 16, 17, 22,
                          28, 29, 32, 40
secded.w128, w129         pen_secded_dec      full                pdr         time-out
                          WIDTH 128, 129
fifo.d1 to d32            pen_fifo DEPTH 1,   full, induction     smtbmc      16 to 61 s
                          2, 3, 4, 5, 6, 8,
                          16, 32, WIDTH 2
axi_rd_issue.prove_id     pen_axi_rd_issue    full                pdr         51 s
axi_rd_issue.prove_ar     pen_axi_rd_issue    full                pdr         352 s
axi_rd_issue.prove_split  pen_axi_rd_issue    full, induction     smtbmc      2 to 28 s
axi_rd_issue.prove_cap    pen_axi_rd_issue    full, induction     smtbmc      272 s
                          (16 IDs, 4 a side
                          requester)
axi_wr.prove              pen_axi_wr          full                pdr         91 s
axi_wr.bmc                pen_axi_wr          bounded, 10 cycles  bmc3        135 s
axi_rd.bmc                pen_axi             bounded, 11 cycles  bmc3        279 s
xeng_fence.d2             pen_xeng_fence      full                pdr         143 s
                          DEPTH 2
xeng_fence.d4_bmc         pen_xeng_fence      bounded, 12 cycles  bmc3        120 s
                          DEPTH 4
jobq.c2, jobq.c4          pen_jobq with 2     full, induction     smtbmc      8 to 12 s
                          or 4 contexts,
                          narrow widths
jobq.c8                   pen_jobq as built   full, induction     smtbmc      51 s
                          (8 contexts)
========================  ==================  ==================  ==========  ============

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

Its longest time under load, 28 seconds, leaves a margin of 452 seconds to
the limit of 480 seconds, which it would reach only with 17 times that
slowdown. The ``make formal NPROC=3`` run of the last row passed all 36 tasks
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
                      coding job and one load at a time. Records: written in
                      posting order, each for a job whose outcome is fixed, with
                      that job's sequence number, tag, opcode and outcome, and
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
                      never fetched)
====================  ==========================================================

The properties below are stated only in the harnesses, because each needs a
data pattern or a model that exists only in the proof.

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
=================  ==========================================================

The cover tasks below are run by the same target and reach every statement.
``axi_rd_issue.cover`` reached the time limit in the run of the table above
and passed in the later run on the final RTL (191 seconds).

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
===================  ======================================================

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
  fills them in order, never in the cycle after an ABORT. Its coding job
  ends with the outcome of the first stop it was given, its loader answers
  an abort with ABORTED, and its record writer completes only a presented
  record.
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
====================  =======================================================

A fault planted in a copy of the RTL, an ABORT reporting NOT_FOUND when it
found its target and COMPLETE when it did not, made ``h_ctx_job`` of the job
queue checker fail and stop the top-level test ``abort_queued`` (seed 1).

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
* The fetch, record and coding job units of ``pen_jobq`` are proved only
  through their contracts, which the simulations check. No property states
  that every job is eventually recorded, which is a liveness property. The
  halt after a record write error is covered only by the window properties.
* No property states that a requester holding its response ready low leaves
  the others' beats flowing. The read path harness only covers that case,
  and the unit testbench measures it (``rd_side_stalled`` and
  ``rd_side_throttled`` in ``make test-axi``).
* The limit of 16 reads and 8 writes outstanding follows from the ID ranges
  and exclusive ownership above, and has no property of its own.
* The properties of section 2 that are stated only in the harnesses have no
  twin in simulation. There the unit and top-level testbenches check the
  delivered data against their own models instead.

6 Running
=========

``make formal`` first copies the sources into ``build/formal/src``, cutting
off each RTL file's assertion section, then runs every task in parallel into
``build/formal``. It prints one line a task with its status and wall-clock
seconds, and ends with ``N passed, M failed``. It fails when any task ends
with a status other than PASS. The run of the table of section 2 took
28 min 24 s (11 min 21 s of processor time) and passed 32 of its 36 tasks.
The later run on the final RTL passed 36 of 36 in about 14 minutes. With
``axi_rd_issue.prove_split`` proved by k-induction, ``make formal NPROC=2``
passed 36 of 36 in 4 min 16 s beside other builds on the machine (load
average 7 to 10), that task in 2 seconds. A single task runs as
``sby -f pen_<unit>.sby <task>`` in ``build/formal`` after
``make -f formal/formal.mk formal-src``, with ``TMPDIR`` set to a short path.
