.. ===========================================================================
.. known_issues.rst : failing tests, missed targets and missing features
.. ===========================================================================

==========================
Peniche-FEC known issues
==========================

1 Top-level tests
=================

The top-level tests below fail for the reason given. They stay in
``dv/top/tests.list`` and are listed in ``dv/top/known_failures.list``, so
``make test-top`` runs and reports them without failing.

==================  ==========================================================
Test                Reason
==================  ==========================================================
inactivation        ``pen_inact`` and ``pen_dense`` are not yet in
                    ``pen_top``, so peeling stops where inactivation would
                    continue
back_to_back_inact  the same
partial             the record's inactivations and rank fields need
                    ``pen_inact`` and ``pen_dense``
accept_recovery     82 of 200 model patterns at ε = 0.44 need inactivation
accept_rs           RS mode (``pen_gfinv`` and the RS program of
                    ``pen_sched``) is not yet built
==================  ==========================================================

2 Testbench
===========

The items below are missing from, or not yet run on, the top-level
testbench.

* No top-level test has run against the RTL, because the design did not yet
  compile as a whole. Tests that then fail for a new reason must be added to
  section 1 with that reason.
* The codeword error-rate table (iterative and ML beside the Singleton bound)
  is printed by the model (``make model-cer``), not measured on the RTL.
* The structure-phase and data-phase cycles are not reported separately,
  because they are not visible at the ports.
* Cover points are checked by the tests that reach them, without a coverage
  database.
