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
dense step and pass 2 of    The structure phase inactivates, eliminates and
the data phase (pen_sched)  reports ``inactivations`` and ``rank``, but the
                            data phase does not use them yet. It writes each
                            record entry from its pass-1 value, so a variable
                            resolved after the first inactivation is written
                            without the terms of the inactive variables, which
                            is a wrong value, and inactive variables are not
                            written. Tests ``inactivation``,
                            ``back_to_back_inact``, ``accept_recovery``,
                            ``ml_deficient``, ``ml_free_dependent``,
                            ``ml_inact_128``, ``ml_crc_last_read`` and
                            ``ecc_single_inact`` fail on wrong writes, with
                            records as the model predicts. ``ml_reset_dense``
                            fails because no syndrome store is issued.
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
ira_recovery         579 of 1,000 (57.9%),        99%           missed, needs
                     measured before                            pass 2 of the
                     inactivation                               data phase
rs_decode            127,157 cycles               150,000       met
===================  ===========================  ============  ==============

The rs_decode figure is the ``accept_rs`` line of ``make top-cycles``, run
on its own as ``make top-run TEST=accept_rs SEED=1``. Its structure phase,
from the erasure bitmap read to the first segment read, takes 10,350 cycles.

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
* The descriptor fetch, the loader and the bitmap reader hold at most four
  read IDs each (``RD_SIDE_IDS``), so each reads at most 64 beats per memory
  round trip, about 0.37 beat a cycle at a 150-cycle latency, even when the
  data path is idle. A profile load takes correspondingly longer.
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
* ``fetch_during_data`` fails for the fetch weakness of section 3. Its
  descriptor is read 13,212 cycles after the doorbell (seed 1), while
  ``fetch_during_data_warm``, which starts after the CRC state clear pass,
  sees 332 cycles. The bound of four read latencies is the testbench's, as
  the specification gives none.
* ``review_scratch_undetermined`` fails. A DECODE with every segment erased
  and 0 scratch slots ends PARTIAL, where the model predicts
  SCRATCH_TOO_SMALL. Section 7.3 of the interface specification asks e + r
  slots of every binary job, while section 5.3 of the unit specification
  skips the scratch check when no erased variable is determined, and the
  design follows the unit specification. The two specifications disagree
  and must be brought into line before the test or the design is changed.
* ``flip2_peel_var_late`` fails. When an uncorrectable variable state word
  is first read in the bitmap phase, the job ends with ECC_ERROR but its
  unrecovered bitmap lists only the unreadable segment, not the erased
  source segments that were written. No segment counts as written for a
  failed job, so every erased source segment must be listed.
* The ``ecc_*`` tests flip every word of a unit's RAMs at one moment. The
  ``flip*`` tests flip one chosen word of each RAM. For the record, the
  failed segments and the CRC state the choice rests on word layouts that
  the unit specification implies but does not state
  (``doc/verification.rst`` section 7.1).
* Counter saturation and an event in the same cycle as a clearing write are
  not tested.
* The harness generator of seed s + 1 repeats the draws of seed s one step
  later, and two runs can fall into step, so a test listed with consecutive
  seeds may run the same stimulus twice. ``random_mix`` has its own
  generator with a scrambled seed for that reason. Scrambling the harness
  generator changes the stimulus of every test, and ``abort_data_16`` then
  fails its setup check because its data reads drain before the ABORT is
  read, so the harness generator is unchanged.
* ``random_mix`` runs without erasure patterns that need inactivation and
  without RS jobs until those features are in ``pen_top``.
* ``pen_fifo`` is proved at DEPTH 1 to 8 only, while it is instantiated at
  16 and 32 too.
* The limit of ``RD_SIDE_IDS`` read IDs a side requester has no formal
  proof, because the proof did not finish reliably within the time limit
  (``doc/formal.rst``). It is checked by an RTL assertion in simulation.
* The coverage exclusions of ``dv/coverage/exclusions.vlt`` are line ranges.
  An edit above a range moves the excluded lines until the range is updated.
* The lcov branch figure of ``make coverage`` counts Verilator's coverage
  points per line and per parameter set of a module, not source branch arms
  (``doc/coverage.rst``).
* Mutant 37 of ``dv/mutants/mutants.tsv`` (``||`` to ``&&`` in the
  write-back drop of ``pen_scrub``) survives ``scrub_single``, its test. The
  terms it weakens matter only when a loader write reaches a word of a slot
  that is valid again by the time of the write-back. A load writes only the
  ranges of its own slot, which is invalid during the load, so this needs the
  lookups to hold the RAM for a whole load. No test reaches that case, and
  the mutant is neither killed nor proved equivalent.
* ``pen_codemem``, ``pen_sched`` and ``pen_sched_rs`` have no testbench of
  their own and are tested at the top level only.
* Mutant 15 of ``dv/mutants/mutants.tsv`` is proved equivalent with eqy
  (``dv/mutants/equiv``) rather than killed by a test. Mutants 3, 4 and 16
  are killed by assertions that restate a pipeline rule of their module.
* Mutant 34 is waived. It adds a prefix step that shifts a 128-bit vector by
  128, so ``pen_dense`` is unchanged, but an eqy proof of the whole unit
  (6,020 partitions) did not finish in 20 minutes. The line of mutant 33 is
  no longer in ``pen_dense.sv``, and ``make mutants`` reports it as line gone.
