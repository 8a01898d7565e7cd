.. ===========================================================================
.. formal.rst : formal proofs of the codec at small sizes
.. ===========================================================================

==========================
Peniche-FEC formal proofs
==========================

1 Method
========

Each proof is a SymbiYosys task in ``formal/pen_<unit>.sby``. A harness
module (``formal/pen_*_fv.sv``) instantiates the unit, drives its inputs
from free variables constrained by assumptions, and keeps a small reference
model of what must come out. The properties are concurrent assertions of one
expression each, because the proof tools take no implication or sequence.

The unit's RTL is read with its own assertions left out, since those use
implications. The harness states each property again. The harness's
``cover`` statements are run as separate tasks to show that the states the
properties talk about are reached.

A full proof holds for every reachable state and is found by property
directed reachability (``abc pdr``). A bounded proof holds for every input
sequence of the stated number of cycles from reset and is found by bounded
model checking (``abc bmc3``). A cover task passes when every cover statement
is reached within its depth. Every task has a time limit of 480 seconds, and
a task that ends without a verdict counts as a failure.

The full proof of ``pen_axi_rd_issue`` runs as three tasks (ID ownership,
command split, AR channel), each keeping one group of properties, because
the whole set did not always finish within the time limit. The full proof of
``pen_axi_wr`` keeps the address-channel group, and its bounded task keeps
every property.

Ordering through a FIFO is checked by the two-symbol method. Two distinct
data values A and B are chosen freely and held constant. The input stream
may carry A once and then B once, with any other values around them. The
tracker counts the entries ahead of each symbol and requires that the
symbol is at the head exactly when that count is zero, and that it leaves
only from there. Loss, duplication and reordering of any entry break one of
these rules for some choice of A and B. Data is 2 bits wide, which gives the
two symbols and two other values.

2 Proofs
========

The proofs run by ``make formal`` are listed in the table below, with the
result of that target. Sizes are the parameters of the unit in the proof.

================  ====================================  ===============  ======  ======
Unit              Property                              Kind             Engine  Result
================  ====================================  ===============  ======  ======
pen_secded_dec    encoder and decoder together. Clean   full, WIDTH      pdr     pass
                  word: data out, no flag. Single       16, 17, 22,
                  error at any code bit: data out,      28, 29, 32,
                  ``o_ce`` only. Double error:          40, 128, 129
                  ``o_ue`` only
pen_fifo          no entry lost, duplicated or          full, DEPTH      pdr     pass
                  reordered across flush, ``o_valid``,  1, 3, 4, 5, 8
                  ``o_empty``, ``o_full`` and
                  ``o_free`` match the count
pen_axi_rd_issue  an ID is granted only when free and   full             pdr     pass
                  goes out on AR only once while
                  outstanding, and no side requester
                  holds more than ``RD_SIDE_IDS``
                  IDs. Each command is split
                  into bursts of 1 to 16 beats that
                  cover its beats once, in address
                  order, with ``last`` on the final
                  burst. AR valid and payload hold
                  under backpressure, no burst
                  crosses 4 KiB
pen_axi           read path: every beat of every        bounded, 11      bmc3    pass
                  command is delivered to its           cycles
                  requester once, in address order,
                  with its own error flag and
                  ``last`` on the final beat, while
                  memory returns IDs in any order and
                  interleaved. No AR reuses a live
                  ID, RREADY is high, idle only when
                  nothing is outstanding
pen_axi_wr        AW IDs 0 to 7, never one with a       full             pdr     pass
                  response pending. AW and W valid and
                  payload hold under backpressure,
                  bursts of at most 64 beats within
                  4 KiB, one response pulse at a time
pen_axi_wr        W beats follow their AW, every beat   bounded, 10      bmc3    pass
                  once and in order with its strobes,   cycles
                  WLAST on the last beat only. One
                  response per command, never ahead of
                  it
pen_xeng_fence    a read or a write overlapping an      full, DEPTH 2    pdr     pass
                  outstanding write is held until that
                  write's last response. Empty exactly
                  when no response is due
pen_xeng_fence    the same                              bounded, 12      bmc3    pass
                                                        cycles, DEPTH 4
================  ====================================  ===============  ======  ======

The cover tasks listed below are run by the same target and reach every
statement.

===================  ======================================================
Task                 States reached
===================  ======================================================
fifo.d5_cover        full FIFO after symbol B has left
axi_rd_issue.cover   a burst cut short by 4 KiB, all 16 read IDs issued
axi_rd.cover         a command completed on one port while another port
                     has two commands in flight, and a beat taken on one
                     port while another port holds its ready low
axi_wr.cover         all 8 write IDs outstanding, an error response
xeng_fence.d4_cover  a range held and later released while writes remain
===================  ======================================================

3 Environment
=============

The assumptions of each harness are the rules of the unit's neighbours, as
given in the unit specification, plus the limits below.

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
  with 1 to 3 write commands an entry, flushes only when no response is due,
  and draws ranges from a 32-byte window.
* ``pen_axi`` is proved with its reorder buffer on the simulation models of
  the SRAM macros (``dv/models``), with no bit errors injected.

4 Limits
========

The following are not proved, or are proved only in part.

* The read path of ``pen_axi`` and the beat order of ``pen_axi_wr`` are
  bounded at 11 and 10 cycles, which covers the first bursts after reset but
  not the reuse of every ID. Deeper bounds, and a full proof of the write
  beat order, did not finish within the time limit.
* ``pen_xeng_fence`` is proved in full at DEPTH 2 only.
* ``pen_fifo`` is instantiated at DEPTH 4, 8, 16 and 32. The proofs cover
  DEPTH 1 to 8, with 3 and 5 for depths that are not a power of two. DEPTH
  16 and 32 are not proved.
* No property states that a requester holding its response ready low leaves
  the others' beats flowing. The read path harness only covers that case,
  and the unit testbench measures it (``rd_side_stalled`` and
  ``rd_side_throttled`` in ``make test-axi``).
* The limit of 16 reads and 8 writes outstanding follows from the ID ranges
  and exclusive ownership above, and has no property of its own.
* ``pen_jobq`` (record order, completion once a context, progress) has no
  proof.
* The harness assertions are not run in simulation.

The RTL carries concurrent assertions that state part of each proved
property again, so that the simulations check them too. They are listed in
the table below.

=================  ==========================================================
Unit               Assertions in the RTL
=================  ==========================================================
pen_secded_dec     ``o_ce`` and ``o_ue`` never together, no flag and data
                   unchanged on a clean word (deferred immediate assertions,
                   because the decoder has no clock)
pen_fifo           count within DEPTH, pointers against the count,
                   ``o_full`` and ``o_empty`` never together, no push
                   into a full FIFO without a pop, no pop when empty
pen_axi_rd_issue   a side requester holds at most ``RD_SIDE_IDS`` IDs, the
                   held counts add up to the IDs in use, the ID on AR is
                   held as outstanding and is not released
                   while AR waits, each burst of 1 beat or more within its
                   command's remaining beats, ``last`` exactly when the
                   burst ends the command, AR ID and length equal to the
                   grant
pen_axi            idle only with no AR, AW or W valid and no response to a
                   requester, no read beat or write response while idle, a
                   beat read from the buffer only with room in its
                   requester's queue, a response held while its ready is low
pen_axi_wr         the ID on AW is held as outstanding, no W beat without a
                   burst that has passed AW, a command response only from a
                   queued burst
pen_xeng_fence     an overlap of either range with any valid entry gives
                   ``o_hit``, ``o_empty`` exactly when no entry is valid, a
                   valid head entry with commands left while not empty
=================  ==========================================================

The properties below have no concurrent twin in the RTL and are stated only
in the harnesses. Each needs a reference model or a tracker of values over
time that the unit does not keep.

=================  ==========================================================
Unit               Properties and reason
=================  ==========================================================
pen_secded_dec     correction of every single error and detection of every
                   double error, which need an encoder to inject errors
                   into a valid code word
pen_fifo           order, loss and duplication, which need the two-symbol
                   tracker
pen_axi_rd_issue   an ID goes out on AR only once while outstanding, and the
                   bursts of a command cover its beats once and in address
                   order, which need a record of the issued bursts
pen_axi            per-requester order, data and error of delivered beats,
                   which need a model of memory. Idle is checked against the
                   bus, not against a count of outstanding transfers
pen_axi_wr         W beat order and data against its AW burst, and exactly
                   one response per command, which need a count of accepted
                   commands a port
=================  ==========================================================

5 Running
=========

``make formal`` runs every task in parallel into ``build/formal``, prints one
line a task with its status, and ends with ``N passed, M failed``. It fails
when any task ends with a status other than PASS. On the 8-core build
machine, shared with other jobs, ``make formal`` passed all 31 tasks in
6 min 25 s, the longest being ``peel_fifo.d8`` at about 6 minutes. A single
task runs as ``sby -f pen_<unit>.sby <task>`` in ``formal/``, with
``TMPDIR`` set to a short path.
