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
arguments and seeds as its own test target, and reports with the standard
tools:

* ``verilator_coverage --write`` merges the data files of all sources;
* ``verilator_coverage --annotate`` writes annotated sources;
* ``verilator_coverage --write-info`` writes the merged data in lcov format;
* ``lcov --extract`` keeps the files under ``rtl/``, and ``genhtml`` renders
  them;
* ``lcov --summary`` gives the line and branch figures that are checked.

Only runs that pass hand over their data, so a failing or timed-out test adds
nothing. A top-level test listed in ``dv/top/known_failures.list`` is
reported and does not fail the target, as in ``make test-top``. The target
fails if a source does not build or run, or if the line or branch figure of
the summary is missing, unreadable or below 90 %.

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
delete the model. Every coverage build names the RTL files by absolute path,
so that the records of one file from different sources merge.

1.1 Counting
------------

A line counts as reached when any coverage point on it was hit in any
instance. lcov counts as branches the points that ``verilator_coverage``
lists for a line with more than one point. These are the arms of ``if``,
``case`` and conditional operators and the statement blocks that share a
line, and they are listed separately for each parameter set of a module.
The branch figure is therefore a count of points, not of source arms, and a
module built with several parameter sets (``pen_fifo``, ``pen_ecc_sp``) has
many. ``verilator_coverage`` also prints its own summary, over every file
that a source builds, testbench models included, into
``build/coverage/report/annotate.txt``. That summary is not checked.

Only files under ``rtl/`` are counted. Packages have no statements. Code in a
generate branch that no build elaborates has no points and is not counted,
for example SRAM macro tiles of a shape that no test builds.

2 Exclusions
============

Every exclusion is a ``coverage_off`` line in ``dv/coverage/exclusions.vlt``,
a Verilator configuration file that every coverage build reads, with a
comment that gives its reason. The lines within a range get no coverage
points. The rules are summarized in the table below.

==================================  =========================================
Range                               Reason
==================================  =========================================
``ifndef SYNTHESIS`` regions of     simulation-only code that synthesis never
``pen_jobq*``, ``pen_ram_*`` and    sees: bit-flip DPI access, random RAM
``pen_regs``                        fill, assertion helper logic
macro selection functions of        constant functions that form localparams
``pen_ram_sp`` and ``pen_ram_tp``   and are evaluated only at elaboration
mask functions of                   the same
``pen_secded_enc`` and
``pen_secded_dec``, ``stat_addr``
of ``pen_regs``
==================================  =========================================

The ranges are line numbers, so an edit above a range moves it. Each range
must be checked against its file when the file changes. No exclusion is made
for the default arm of a case over an enumerated state, because these arms
can be reached from an illegal encoding.

3 Results
=========

The figures below were measured by ``make coverage`` with ``COV_JOBS=2``,
most of the time going to the build and runs of the top-level testbench. Of
the 56 top-level runs, 50 passed and handed over their data. The 6 runs of
tests listed in ``dv/top/known_failures.list`` failed as listed and added
nothing. Every unit source passed.

=============================  =======  =====  ========  ======
File                           Lines    Num    Branches  Num
=============================  =======  =====  ========  ======
``pen_axi_arb.sv``             100.0 %     18  100.0 %       96
``pen_axi_rd_issue.sv``        100.0 %     76  100.0 %      180
``pen_axi_rob.sv``             100.0 %    113  100.0 %      258
``pen_axi_wr.sv``              100.0 %    156  100.0 %      362
``pen_codemem.sv``             100.0 %     39  100.0 %       24
``pen_codemem_load.sv``        94.1 %     254  94.2 %       120
``pen_codemem_lookup.sv``      100.0 %     88  100.0 %      206
``pen_ecc_sp.sv``              100.0 %     10  100.0 %      180
``pen_ecc_tp.sv``              100.0 %     10  100.0 %       96
``pen_fifo.sv``                100.0 %     28  98.4 %       490
``pen_jobq.sv``                100.0 %    159  98.1 %        52
``pen_jobq_cpl.sv``            96.9 %      96  95.7 %        23
``pen_jobq_exec.sv``           81.4 %     194  72.7 %        55
``pen_jobq_fetch.sv``          100.0 %     97  100.0 %       24
``pen_peel.sv``                99.0 %     200  97.9 %       468
``pen_peel_chk.sv``            98.6 %      73  98.8 %       160
``pen_peel_fifo.sv``           100.0 %     28  100.0 %      210
``pen_peel_queue.sv``          100.0 %     54  100.0 %      122
``pen_peel_var.sv``            100.0 %     64  100.0 %      140
``pen_ram_array.sv``           100.0 %      3  100.0 %       48
``pen_ram_sp.sv``              100.0 %      7  100.0 %       72
``pen_ram_tp.sv``              100.0 %     21  100.0 %      156
``pen_regs.sv``                100.0 %    170  97.6 %        41
``pen_sched.sv``               99.6 %     276  100.0 %       76
``pen_sched_fifo.sv``          100.0 %     24  100.0 %      116
``pen_sched_gen.sv``           99.6 %     234  100.0 %       63
``pen_secded_dec.sv``          100.0 %      4  100.0 %       84
``pen_xeng.sv``                100.0 %     96  100.0 %      230
``pen_xeng_crc.sv``            100.0 %    132  98.1 %       320
``pen_xeng_crc128.sv``         100.0 %      9  100.0 %       22
``pen_xeng_exec.sv``           99.6 %     262  96.1 %       608
``pen_xeng_fence.sv``          100.0 %     29  97.4 %        76
``pen_xeng_gather.sv``         100.0 %     52  100.0 %      134
``pen_xeng_lane.sv``           100.0 %     63  100.0 %      144
total                          98.1 %   3139   98.6 %    5456
=============================  =======  =====  ========  ======

``pen_top.sv``, ``pen_axi.sv`` and the packages hold only instances,
declarations and continuous assignments, so they have no counted lines.
``pen_secded_enc.sv`` has none left after the exclusions. The RTL holds no
``cover`` statements. The test plan's cover points are checked by the
assertions of the tests that reach them, so a cover point counts as reached
only when its test passes in the ``top`` source.

The uncovered lines are listed in the table below.

=============================  ================================================
Lines                          Code
=============================  ================================================
``pen_jobq_exec.sv`` 75-78,    RS jobs, which skip the structure phase, their
126-132                        scratch need
``pen_jobq_exec.sv`` 145-147,  halt of the engine, after a record write error,
169-171, 189-192, 231-234,     while a job is in its structure phase, scratch
247-250                        check, data phase or bitmap phase
``pen_jobq_exec.sv`` 236-237,  bus and ECC errors reported at the end of the
252-253, 265-268               marking pass and by the bitmap phase, state
                               default (284)
``pen_codemem_load.sv``        RS profiles: table size, header check and the
206-228, 463-474, 585,         RS section of the image
612-613
``pen_jobq_cpl.sv`` 133-134,   error response to the second beat of a record,
152                            state default
``pen_peel.sv`` 229-230        drain after an error during the check scan
``pen_peel_chk.sv`` 185,       state defaults
``pen_sched.sv`` 423,
``pen_sched_gen.sv`` 351
``pen_xeng_exec.sv`` 516       a read of a slot poisoned by an earlier error
=============================  ================================================

4 Running
=========

``make coverage`` prints the file list and the summary of lcov and the two
checked figures. It leaves its report in ``build/coverage/report``: the
merged data (``merged.dat``), annotated sources (``annotate``), the lcov
data of the RTL (``rtl.info``), its HTML pages (``html``), the file list
(``files.txt``) and the summary (``summary.txt``). ``COV_JOBS`` sets the
number of top-level tests run at once (8) and ``COV_TIMEOUT`` the wall-clock
limit of one test in seconds (480). ``lcov`` and ``genhtml`` come from the
Debian package ``lcov`` (``apt-get install -y lcov``).
