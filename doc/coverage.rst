.. ===========================================================================
.. coverage.rst : line and branch coverage of the RTL
.. ===========================================================================

=======================
Peniche-FEC coverage
=======================

1 Method
========

Line and branch coverage is measured with Verilator (``--coverage-line``
and ``--coverage-user``) on every testbench that builds with it. ``make
coverage`` builds each one into ``build/coverage``, runs it with the same
arguments and seeds as its own test target, and merges the data files with
``verilator_coverage``. Only runs that pass hand over their data, so a
failing or timed-out test adds nothing. A top-level test listed in
``dv/top/known_failures.list`` is reported and does not fail the target, as
in ``make test-top``. The target fails if a source does not
build or run, if an RTL file is built by no source, if the lines or the
branches of the RTL fall below 90 %, or if a cover point is not reached.

The sources are listed in the table below.

=======  ====================  ================================================
Source   Testbench             Runs
=======  ====================  ================================================
axi      ``dv/units/axi``      ``AXI_RUN_ARGS`` of its ``unit.mk``
peel     ``dv/units/peel``     ``PEEL_RUN_ARGS`` of its ``unit.mk``
xeng     ``dv/units/xeng``     ``XENG_RUN_ARGS`` of its ``unit.mk``
edac     ``dv/units/edac``     seed ``EDAC_SEED`` of its ``unit.mk``
gfinv    ``dv/units/gfinv``    ``GFINV_RUN_ARGS`` of its ``unit.mk``
top      ``dv/top``            every line of ``tests.list``
=======  ====================  ================================================

The ``edac`` and ``top`` harnesses do not write coverage themselves. Their
coverage builds bind ``pen_cov_dump`` into the testbench top. Its final
block writes the data file named by ``+verilator+coverage+file+`` while the
model still exists, because both harnesses call ``final()`` before they
delete the model.

1.1 Counting
------------

Each record of a Verilator data file carries a type (``t``), a comment
(``o``), its first line (``l``) and the source lines it stands for (``S``).
Records of the same file, line, column, type and comment are merged across
instances and sources, and count as reached when any of them was hit.

* A branch is a record of type ``branch`` (the taken and the not-taken arm of
  every ``if``, the implicit ``else`` included, and both arms of a
  conditional operator) or a record of type ``line`` with comment ``case``
  (one case item).
* A line is a source line named in the ``S`` field of a ``line`` or
  ``branch`` record, or the first line of a ``line`` record without one. It
  is reached when every record that names it was hit.

Only files under ``rtl/`` are counted. Packages have no statements. Code in a
generate branch that no build elaborates has no records and is not counted,
for example SRAM macro tiles of a shape that no test builds.

2 Exclusions
============

Every exclusion is a rule in ``dv/coverage/exclusions.txt`` with its reason.
A rule that names a function or line range that no longer exists fails the
target. The rules are summarized in the table below.

==================================  =========================================
Rule                                Reason
==================================  =========================================
``ifndef SYNTHESIS`` regions        simulation-only code that synthesis never
                                    sees: bit-flip DPI access, random RAM
                                    fill, assertion helper logic
macro selection functions of        constant functions that form localparams
``pen_ram_sp`` and ``pen_ram_tp``   and are evaluated only at elaboration
mask functions of                   the same
``pen_secded_enc`` and
``pen_secded_dec``
==================================  =========================================

No exclusion is made for the default arm of a case over an enumerated state,
because these arms can be reached from an illegal encoding.

3 Results
=========

The figures below were measured by ``make coverage`` on 8 cores, most of
the time going to the build of the top-level testbench. Of the 55 top-level
runs, 49 passed and handed over their data. The 6 runs of tests listed in
``dv/top/known_failures.list`` failed as listed and added nothing.

=============================  ====================  ====================
File                           Lines                 Branches
=============================  ====================  ====================
``pen_axi_arb.sv``             18/18 (100.0 %)       8/8 (100.0 %)
``pen_axi_rd_issue.sv``        64/64 (100.0 %)       18/18 (100.0 %)
``pen_axi_rob.sv``             125/125 (100.0 %)     28/28 (100.0 %)
``pen_axi_wr.sv``              156/156 (100.0 %)     38/38 (100.0 %)
``pen_codemem.sv``             39/39 (100.0 %)       18/18 (100.0 %)
``pen_codemem_load.sv``        234/254 (92.1 %)      113/121 (93.4 %)
``pen_codemem_lookup.sv``      88/88 (100.0 %)       30/30 (100.0 %)
``pen_ecc_sp.sv``              10/10 (100.0 %)       4/4 (100.0 %)
``pen_ecc_tp.sv``              10/10 (100.0 %)       4/4 (100.0 %)
``pen_jobq.sv``                159/159 (100.0 %)     49/50 (98.0 %)
``pen_jobq_cpl.sv``            91/95 (95.8 %)        26/28 (92.9 %)
``pen_jobq_exec.sv``           152/194 (78.4 %)      34/46 (73.9 %)
``pen_jobq_fetch.sv``          97/97 (100.0 %)       26/26 (100.0 %)
``pen_peel.sv``                197/199 (99.0 %)      72/72 (100.0 %)
``pen_peel_chk.sv``            72/73 (98.6 %)        17/18 (94.4 %)
``pen_peel_fifo.sv``           28/28 (100.0 %)       12/12 (100.0 %)
``pen_peel_queue.sv``          54/54 (100.0 %)       14/14 (100.0 %)
``pen_peel_var.sv``            64/64 (100.0 %)       12/12 (100.0 %)
``pen_ram_array.sv``           3/3 (100.0 %)         2/2 (100.0 %)
``pen_ram_sp.sv``              7/7 (100.0 %)         4/4 (100.0 %)
``pen_ram_tp.sv``              21/21 (100.0 %)       12/12 (100.0 %)
``pen_regs.sv``                154/155 (99.4 %)      53/54 (98.1 %)
``pen_sched.sv``               275/276 (99.6 %)      80/81 (98.8 %)
``pen_sched_fifo.sv``          24/24 (100.0 %)       10/10 (100.0 %)
``pen_sched_gen.sv``           233/234 (99.6 %)      61/62 (98.4 %)
``pen_secded_dec.sv``          4/4 (100.0 %)         0/0 (100.0 %)
``pen_secded_enc.sv``          0/0 (100.0 %)         0/0 (100.0 %)
``pen_xeng.sv``                96/96 (100.0 %)       39/39 (100.0 %)
``pen_xeng_crc.sv``            131/132 (99.2 %)      51/52 (98.1 %)
``pen_xeng_crc128.sv``         9/9 (100.0 %)         0/0 (100.0 %)
``pen_xeng_exec.sv``           260/262 (99.2 %)      76/81 (93.8 %)
``pen_xeng_fence.sv``          29/29 (100.0 %)       16/16 (100.0 %)
``pen_xeng_fifo.sv``           14/14 (100.0 %)       8/8 (100.0 %)
``pen_xeng_gather.sv``         52/52 (100.0 %)       24/24 (100.0 %)
``pen_xeng_lane.sv``           63/63 (100.0 %)       10/10 (100.0 %)
total                          3033/3108 (97.6 %)    969/1002 (96.7 %)
=============================  ====================  ====================

``pen_top.sv``, ``pen_axi.sv`` and the packages hold only instances,
declarations and continuous assignments, so they have no counted lines.
``pen_secded_enc.sv`` and ``pen_secded_dec.sv`` have none left after the
exclusions. The RTL holds no ``cover`` statements. The test plan's cover
points are checked by the assertions of the tests that reach them, so a cover
point counts as reached only when its test passes in the ``top`` source.

The largest uncovered areas are listed in the table below.

============================  ================================================
Lines                         Code
============================  ================================================
``pen_jobq_exec.sv`` 123-149  RS jobs, which skip the structure phase, and bus
                              and ECC errors reported by the structure phase
``pen_jobq_exec.sv`` 187-252  errors in the marking pass after the last CRC
                              attempt, halt during commit, errors reported by
                              the bitmap phase
``pen_codemem_load.sv``       RS profiles: table size, header check and the
205-228, 462-474              RS section of the image
``pen_jobq_cpl.sv`` 132-151   halt while a record waits, state default
============================  ================================================

4 Running
=========

``make coverage`` prints one line a file and the total, then the largest
uncovered line ranges. It leaves the merged data in
``build/coverage/merged.dat``, annotated sources in
``build/coverage/annotate``, every missed line range and branch in
``build/coverage/missed.txt`` and the printed report in
``build/coverage/report.txt``. ``COV_JOBS`` sets the number of top-level
tests run at once (8) and ``COV_TIMEOUT`` the wall-clock limit of one test in
seconds (480).
