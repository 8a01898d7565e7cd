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
inactivation and dense      Peeling ends where inactivation would continue, so
elimination (pen_inact,     the job writes the iterative result and ends
pen_dense)                  PARTIAL where maximum-likelihood decoding would
                            recover more. Record fields ``inactivations`` and
                            ``rank`` are always 0. Tests ``inactivation``,
                            ``back_to_back_inact``, ``partial``,
                            ``nothing_determined``, ``accept_recovery``,
                            ``ml_deficient``, ``ml_free_dependent``,
                            ``ml_inact_128``, ``ml_inact_129``,
                            ``ml_crc_last_read``, ``ml_reset_dense``,
                            ``ecc_single_inact`` and ``ecc_double_inact``
                            fail.
RS decoding (pen_gfinv and  RS profiles load, but a DECODE or ENCODE on one
the RS program of           ends PARTIAL, writes nothing and lists every
pen_sched)                  source segment as unrecovered, even with no
                            erasure. Tests ``accept_rs``, ``rs_15_11``,
                            ``rs_64_56``, ``rs_40_8``, ``rs_255_223``,
                            ``rs_encode``, ``rs_crc_last_read``,
                            ``rs_slverr_stream`` and ``rs_reset_inversion``
                            fail.
abort inputs of pen_peel    Only ``pen_xeng`` takes ``datapath_abort``. A
and pen_sched               stopped job finishes its structure phase before it
                            stops, and in the data phase ``pen_sched`` still
                            issues the rest of its program, which ``pen_xeng``
                            drops. The outcome is correct but the stop takes
                            longer than it needs to.
==========================  ===================================================

2 Targets
=========

The acceptance figures below were measured with ``make top-cycles``. The
requirements' targets are unchanged.

===================  ===========================  ============  ==============
Measurement          Result                       Target        Status
===================  ===========================  ============  ==============
ira_decode           347,317 cycles               800,000       met
ira_encode           462,096 cycles               500,000       met
ira_recovery         579 of 1,000 (57.9%)         99%           missed, needs
                                                                inactivation
rs_decode            no result                    150,000       not measured,
                                                                RS not built
===================  ===========================  ============  ==============

The codeword error-rate table is printed by the reference model
(``make model-cer``) and is not measured on the RTL.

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
* ``pen_peel`` resolves an IRA staircase at about 14.5 cycles an edge, because
  each link waits for the previous one. The structure phase of the team
  code's encode takes 20,972 cycles.
* ``pen_jobq`` dispatches a coding job only after the previous coding job's
  record is written.
* The descriptor fetch has no read ID of its own. While the data path holds
  all 16 IDs and cannot take their beats, an ABORT is not read. In
  ``abort_running`` the CRC state clear pass after reset holds the data
  path, and the ABORT is read about 13,400 cycles after its doorbell.
* The scrubber's events are counted in the ``ECC_CODEMEM`` source, together
  with those of the jobs' lookups, so software cannot tell them apart.
* The scrubber yields to the lookups and the loader only. The RS table port
  of ``pen_codemem`` is not in this build, and it must also take priority
  over the scrubber.

4 Verification
==============

* The formal proofs of the ``pen_axi`` read path and write order are bounded
  (11 and 10 cycles), ``pen_jobq`` has no proof, and the harness assertions of
  the proofs are not run in the simulator. ``doc/formal.rst`` lists the
  properties that have no concurrent twin in the RTL.
* The SRAM flip tests flip every word of a unit's RAMs at one moment, not one
  chosen word.
* ``pen_codemem`` and ``pen_sched`` have no testbench of their own and are
  tested at the top level only.
* Mutant 15 of ``dv/mutants/mutants.tsv`` is proved equivalent with eqy
  (``dv/mutants/equiv``) rather than killed by a test. Mutants 3, 4 and 16
  are killed by assertions that restate a pipeline rule of their module.
* Mutant 34 is waived. It adds a prefix step that shifts a 128-bit vector by
  128, so ``pen_dense`` is unchanged, but an eqy proof of the whole unit
  (6,020 partitions) did not finish in 20 minutes. The line of mutant 33 is
  no longer in ``pen_dense.sv``, and ``make mutants`` reports it as line gone.
