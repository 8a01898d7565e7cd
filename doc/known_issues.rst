.. ===========================================================================
.. known_issues.rst : failing tests, missed targets and missing features
.. ===========================================================================

==========================
Peniche-FEC known issues
==========================

1 Features not yet built
========================

The top-level tests below fail because the feature they check is not yet in
``pen_top``. They stay in ``dv/top/tests.list`` and are listed in
``dv/top/known_failures.list``, so ``make test-top`` runs and reports them
without failing.

==================  ==========================================================
Test                Reason
==================  ==========================================================
inactivation        ``pen_inact`` and ``pen_dense`` are not yet in
                    ``pen_top``, so peeling stops where inactivation would
                    continue
back_to_back_inact  the same
partial             the record's inactivations and rank fields need
                    ``pen_inact`` and ``pen_dense``
accept_recovery     patterns at ε = 0.44 that need inactivation end PARTIAL,
                    so the rate is below target (section 3)
accept_rs           RS mode (``pen_gfinv`` and the RS program of
                    ``pen_sched``) is not yet built
==================  ==========================================================

2 Failing tests
===============

The tests below fail against the current RTL although the feature is built.
Each is listed with the behaviour that was observed.

==================  ==========================================================
Test                Observed
==================  ==========================================================
crc_last_read       A segment that failed its CRC is counted as failed again
                    in the retry attempt (CRC failures 2), and the job ends
                    CRC_ERROR where one retry gives COMPLETE.
crc_retry_jitter    the same, with a retry limit of 3
ecc_double_profile  After an uncorrectable profile word the job ends
                    ECC_ERROR, but its unrecovered bitmap is not the set of
                    erased source segments. Some are missing under
                    Verilator, and all k bits are set under the simulator.
ecc_double_peel     After uncorrectable variable-state words the unrecovered
                    bitmap omits erased source segments. The specification
                    does not say where the erased set is kept once the
                    variable state is lost.
abort_running       An ABORT posted with 16 reads in flight is read from the
                    ring about 13,000 cycles later, while its target still
                    runs, and ends NOT_FOUND after the target completes.
==================  ==========================================================

3 Targets
=========

The acceptance figures below were measured with ``make top-cycles`` on the
Verilator build. The requirements' targets are unchanged.

===================  ===========================  ============  ==============
Measurement          Result                       Target        Status
===================  ===========================  ============  ==============
ira_decode           347,317 cycles               800,000       met
ira_encode           462,096 cycles               500,000       met
ira_recovery         579 of 1,000 (57.9 %)        99 %          missed
rs_decode            no result, RS not built      150,000       not measured
===================  ===========================  ============  ==============

4 Testbench
===========

The items below are missing from the top-level testbench or were not run.

* ``rtl/pen_top.f`` did not list the package files of the units when the
  tests were run, so the RTL was compiled from a private file list holding
  the same files. ``make test-top`` with the committed list fails to build
  until the list is complete.
* The codeword error-rate table (iterative and ML beside the Singleton bound)
  is printed by the model (``make model-cer``), not measured on the RTL.
* The structure phase is reported only as the cycles from the erasure bitmap
  read to the first segment read, for the decode measurement.
* Cover points are checked by the tests that reach them, without a coverage
  database.
* The SRAM flip tests flip one or two bits in every word of a unit's RAMs at
  one moment, not in one chosen word, so they show correction and detection
  but not the handling of an isolated error.
* Under the simulator, ``make test-top`` takes several minutes, most of it in
  the acceptance tests.
