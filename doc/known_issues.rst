.. ===========================================================================
.. known_issues.rst : failing tests, missed targets and missing features
.. ===========================================================================

==========================
Peniche-FEC known issues
==========================

1 Features not yet built
========================

The features below are specified in the interface and unit specifications
but are not yet in ``pen_top``. Their top-level tests stay in
``dv/top/tests.list`` and are listed in ``dv/top/known_failures.list``, so
``make test-top`` runs and reports them without failing.

==========================  ===================================================
Feature                     Effect and failing tests
==========================  ===================================================
RS decoding (pen_gfinv and  RS profiles load, but a DECODE or ENCODE on one
the RS program of           ends PARTIAL, writes nothing and lists every
pen_sched)                  source segment as unrecovered. Test ``accept_rs``
                            fails.
ABORT of a running job      ``pen_peel`` and ``pen_sched`` take ``i_abort``,
                            but ``pen_jobq`` does not drive it yet
                            (``datapath_abort`` of ``pen_top`` is held low). An
                            ABORT whose target is running ends NOT_FOUND after
                            the target completes. Test ``abort_running``
                            fails.
scrubber (pen_scrub)        ``SCRUB_INTERVAL`` is stored but has no effect.
                            Design review case R5 is not covered.
==========================  ===================================================

2 Targets
=========

The acceptance figures below were measured with ``make top-cycles``, built
with ``TOP_TOOL=verilator``. The requirements' targets are unchanged.

===================  ===========================  ============  ==============
Measurement          Result                       Target        Status
===================  ===========================  ============  ==============
ira_decode           348,372 cycles               800,000       met
ira_encode           463,224 cycles               500,000       met
ira_recovery         996 of 1,000 (99.6%)         99%           met
rs_decode            no result                    150,000       not measured,
                                                                RS not built
===================  ===========================  ============  ==============

The codeword error rate is measured on the RTL by ``make top-cer`` with
30 patterns a point, which resolves a rate no finer than 1 in 30. The
reference model gives the same table with more patterns (``make model-cer``).

3 Implementation
================

The items below were measured or found by reasoning and are not yet fixed.

* ``make synth`` meets 12.5 ns by the synthesis tool's layout estimate
  (worst slack +0.016 ns at ``pen_top``), but the netlist as written, without
  layout buffering, misses by up to 4.7 ns. The deepest paths are the
  segment address multiply of ``pen_sched_gen``, the fence compare into
  ``pen_xeng``'s operation ready, the ring arithmetic of ``pen_jobq_fetch``,
  the RS table size of ``pen_codemem_load`` and the 4 KiB split of
  ``pen_axi``. Place and route, hold timing, equivalence of the netlist and
  gate-level simulation have not been run.
* The 8192 × 32 SRAM macro read takes about 9.4 ns at the slow corner, which
  leaves about 2 ns for the wrapper's row select and setup.
* ``pen_axi`` issues at most one read burst and one write burst every two
  cycles. This costs nothing for 16-beat bursts, but single-beat commands top
  out at half a beat a cycle.
* A requester of ``pen_axi`` that lowers its response ready after a beat left
  the reorder buffer holds the shared response bus until it takes the beat.
* ``pen_xeng`` reads the trailer beat on every CRC fetch of a last stripe, not
  only on the first, so last stripes run at about 0.7 beat a cycle.
* ``pen_peel`` resolves an IRA staircase at about 15 cycles an edge, because
  each link waits for the previous one. The structure phase of the team
  code's encode takes 21,554 cycles (``make test-peel``).
* The resolving check of every resolution takes a read-modify-write slot of
  the check pipeline to be marked as a pivot. Peeling therefore costs one
  edge more a resolution, and the team code's decode at ε = 0.40 runs at
  2.90 cycles a peeled edge where it ran at 2.14 (``make test-peel``). A
  blind write of the known final word does not help, because the check RAM
  alternates reads and write-backs, so the write still takes a read slot.
* The leftover pass reads the check state of every check until the rank
  equals the number of inactivations, so a rank-deficient phase reads all
  m checks. The forced pattern with 128 inactivations, whose checks hold
  129 erased variables each, takes 114,376 cycles (``make test-peel``).
* ``pen_jobq`` dispatches a coding job only after the previous coding job's
  record is written.
* The binary data phase executes one beat of one operation a cycle in
  ``pen_xeng``. The team code's encode spends 131,008 of its 363,774
  data-phase cycles on slot and store beats beside its 227,392 fetched beats,
  so it runs at 63% of the memory-bound rate. Pass 2 fetches every received
  member again for the entries from ``rec_first``. The 0.44 pattern of the
  measured results fetched 101,568 beats in pass 2 against 217,024 in pass 1.

4 Verification
==============

* The formal proofs of the ``pen_axi`` read path and write order are bounded
  (11 and 10 cycles), ``pen_jobq`` has no proof, and the harness assertions of
  the proofs are not run in the simulator. ``doc/formal.rst`` lists the
  properties that have no concurrent twin in the RTL.
* The SRAM flip tests flip every word of a unit's RAMs at one moment, not one
  chosen word.
* ``pen_codemem`` and ``pen_sched`` have no testbench of their own and are
  tested at the top level only. The abort path of ``pen_sched`` has not been
  run, because ``datapath_abort`` is held low.
* ``pen_sched`` no longer uses ``pen_sched_fifo``, so mutant 27, which is
  drawn in that file, cannot be killed. The line of mutant 28 is no longer
  in ``pen_sched_gen.sv``.
* Mutant 15 of ``dv/mutants/mutants.tsv`` is proved equivalent with eqy
  (``dv/mutants/equiv``) rather than killed by a test. Mutants 3, 4 and 16
  are killed by assertions that restate a pipeline rule of their module.
* Mutant 34 is waived. It adds a prefix step that shifts a 128-bit vector by
  128, so ``pen_dense`` is unchanged, but an eqy proof of the whole unit
  (6,020 partitions) did not finish in 20 minutes. The line of mutant 33 is
  no longer in ``pen_dense.sv``, and ``make mutants`` reports it as line gone.
