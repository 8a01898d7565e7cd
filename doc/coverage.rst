.. ===========================================================================
.. coverage.rst : line, branch and cover point coverage of the RTL
.. ===========================================================================

=======================
Peniche-FEC coverage
=======================

1 Method
========

Line and branch coverage is measured with Verilator (``--coverage-line`` and
``--coverage-user``) on every testbench that builds with it. ``make
coverage`` builds each one into ``build/coverage``, runs it with the same
arguments and seeds as its own test target, merges the data and reports it
with the standard tools:

* ``verilator_coverage --write`` merges the data files of all sources, and
  separately those of the top-level tests;
* ``verilator_coverage --annotate`` writes annotated sources;
* ``report.py flatten`` drops the hierarchy of every point, and
  ``verilator_coverage --write`` sums the points of one source position;
* ``verilator_coverage --write-info`` writes those sums in lcov format;
* ``lcov --extract`` keeps the files under ``rtl/``, and ``genhtml`` renders
  them;
* ``lcov --summary`` gives the line and branch figures of the whole RTL;
* ``dv/coverage/report.py`` sums the same lcov records for each unit of
  ``dv/coverage/units.tsv`` and lists the cover points of section 2.

The sources are listed in the table below.

=======  ====================  ================================================
Source   Testbench             Runs
=======  ====================  ================================================
axi      ``dv/units/axi``      ``AXI_RUN_ARGS`` of its ``unit.mk``
peel     ``dv/units/peel``     ``PEEL_RUN_ARGS`` of its ``unit.mk``
inact    ``dv/units/inact``    ``INACT_RUN_ARGS`` of its ``unit.mk``
xeng     ``dv/units/xeng``     ``XENG_RUN_ARGS`` of its ``unit.mk``
edac     ``dv/units/edac``     seed ``EDAC_SEED`` of its ``unit.mk``
dense    ``dv/units/dense``    ``DENSE_RUN_ARGS`` of its ``unit.mk``
gfinv    ``dv/units/gfinv``    ``GFINV_RUN_ARGS`` of its ``unit.mk``
regs     ``dv/units/regs``     ``REGS_RUN_ARGS`` of its ``unit.mk``
scrub    ``dv/units/scrub``    ``SCRUB_RUN_ARGS`` of its ``unit.mk``
sched    ``dv/units/sched``    ``SCHED_RUN_ARGS`` of its ``unit.mk``
state    ``dv/units/state``    ``STATE_RUN_ARGS`` of its ``unit.mk``
top      ``dv/top``            every line of ``tests.list``
=======  ====================  ================================================

Only runs that pass hand over their data, so a failing or timed-out test adds
nothing. A top-level test listed in ``dv/top/known_failures.list`` is
reported and does not fail the target, as in ``make test-top``, but its data
is not counted. Every coverage build names the RTL files by absolute path, so
that the records of one file from different sources merge, and the report
fails if a source names an RTL file by a relative path.

The target fails if a source does not build or run, if a figure is missing or
unreadable, if the line or branch figure of the whole RTL or of any unit is
below 90 %, if an RTL file belongs to no unit or to two, or if a cover point
of section 2 is missing or not hit.

1.1 Counting
------------

A line counts as reached when any coverage point on it was hit in any
instance. lcov counts as branches the points that ``verilator_coverage``
lists for a line with more than one point. These are the arms of ``if``,
``case`` and conditional operators and the statement blocks that share a
line. Verilator writes each point once for every hierarchy that holds it,
so an instance, a parameter set and a testbench each have their own copy.
The figures count each source position once, as hit when any copy was hit,
because the hierarchy field is dropped before the copies are summed. A
unit testbench therefore adds to its unit's figures and never lowers them.
The branch figure is still a count of Verilator's points, not of the arms
that a language reference would count. ``report.py`` counts each record as
lcov does, so its total equals the ``lcov --summary`` figure. Figures
measured before this rule counted every copy of a point separately, so their
branch counts and totals are not comparable with later ones.

Only files under ``rtl/`` are counted. Packages have no statements. Code in a
generate branch that no build elaborates has no points and is not counted,
for example SRAM macro tiles of a shape that no test builds.

1.2 Units
---------

The units of the table are those of the unit specification. Each RTL file
belongs to exactly one, as listed below.

================  ===========================================================
Unit              Files
================  ===========================================================
pen_regs          ``pen_regs.sv``
pen_jobq          ``pen_jobq*.sv``
pen_axi           ``pen_axi*.sv``
pen_codemem       ``pen_codemem*.sv``, ``pen_scrub.sv``
pen_peel          ``pen_peel*.sv``
pen_inact         ``pen_inact.sv``
pen_dense         ``pen_dense.sv``
pen_gfinv         ``pen_gfinv*.sv``
pen_sched         ``pen_sched*.sv``
pen_xeng          ``pen_xeng*.sv``
pen_edac          ``pen_ecc_*.sv``, ``pen_ram_*.sv``, ``pen_secded_*.sv``
pen_state         ``pen_state*.sv``
common            ``pen_fifo.sv``, ``pen_top.sv``
================  ===========================================================

The table also gives, for each unit, the figures of the top-level tests
alone. They show which units the top level exercises by itself, and they are
not checked against the 90 % figure.

2 Cover points
==============

The cover points of the test plan (section 4 of ``doc/verification.rst``)
are SVA ``cover property`` statements in ``dv/coverage/pen_cover.sv``. The
coverage build binds the module into ``pen_top`` by name, so its ports
connect to the nets between the units without a change to the RTL. The
signals it takes from inside a unit (the descriptor checks of
``pen_jobq_fetch``, the phase sequencer ``pen_jobq_exec``, the scrubber
grants of ``pen_codemem``, the fence of ``pen_xeng``, the arrival intake of
``pen_peel_intake`` and ``pen_peel_resume``, and the save and check
registers of ``pen_state_save`` and ``pen_state_load``) are named
hierarchically, so that a renamed signal stops the build rather than losing
its point. Small trackers in the same module follow
the phase of the running job, the outstanding reads at the AXI port and the
record writes.

Verilator counts each point with ``--coverage-user``. ``report.py covers``
reads the merged data of the top-level tests and prints every label of
``dv/coverage/cover_points.tsv`` with its hit count and the test plan point
it stands for. A listed point that is missing from the data or was never hit,
or a point in the data that is not listed, fails the target.

Several plan points are split into one cover point for each case they name
(each ring, requester, job phase, SEC-DED source, image kind and check of
state-in). Two points are measured through a condition that can be seen from
the nets between units: "determined variable depending on a free inactive
one" is covered as a rank-deficient structure phase that still determines
variables, and "reset in the dense step" as a reset during the data phase of
a job with inactivations.

3 Exclusions
============

Every exclusion is a pair of ``// verilator coverage_off`` and ``//
verilator coverage_on`` comments in the RTL, with a one-line reason above
them. The lines between them get no coverage points. Because the comments
stand in the code, an edit above them does not move them. The exclusions are
listed in the table below.

=====================================  ======================================
Code                                   Reason
=====================================  ======================================
every ```ifndef SYNTHESIS`` region     assertions and their helpers, and the
(``pen_dense``, ``pen_jobq*``,         testbench access to the RAM arrays
``pen_ram_*``, ``pen_regs``,           (bit flips, random fill); synthesis
``pen_sched``, ``pen_sched_gen``,      never sees them
``pen_scrub``)
macro choice functions of              constant functions that form
``pen_ram_sp`` and ``pen_ram_tp``      localparams, evaluated at elaboration
mask functions of                      the same
``pen_secded_enc`` and
``pen_secded_dec``
``stat_addr`` of ``pen_regs``          called with constant arguments only,
                                       folded at elaboration
=====================================  ======================================

No exclusion is made for the default arm of a case over an enumerated state,
because these arms can be reached from an illegal encoding.

4 Results
=========

The figures below were measured by ``make coverage COV_JOBS=3`` on commit
``c35f27f``, the RTL with errors-and-erasures decoding for binary and RS
profiles. Every unit source and all 211 top-level runs of ``tests.list``
passed and handed over their data, and ``dv/top/known_failures.list`` was
empty. The target passed.

=============  =======  =====  ========  ======  =========  ============
Unit           Lines    Num    Branches  Num     Top lines  Top branches
=============  =======  =====  ========  ======  =========  ============
pen_regs       100.0 %    207   99.6 %      462    99.5 %     97.9 %
pen_jobq        94.8 %    673   93.0 %      213    94.8 %     93.0 %
pen_axi        100.0 %    376  100.0 %      922   100.0 %    100.0 %
pen_codemem     99.4 %    532   99.3 %      589    99.2 %     99.3 %
pen_peel        98.5 %   1228   97.9 %     2848    97.8 %     97.3 %
pen_inact       99.1 %    106   99.2 %      372    99.1 %    100.0 %
pen_dense      100.0 %     91   99.5 %      369   100.0 %     98.3 %
pen_gfinv       98.9 %    472   96.3 %     1136    95.8 %     95.2 %
pen_sched       97.1 %   1148   97.0 %      331    97.1 %     97.0 %
pen_xeng       100.0 %    848   98.9 %     2054    99.1 %     97.4 %
pen_edac       100.0 %     55   99.9 %      801   100.0 %    100.0 %
common         100.0 %     37   97.6 %     1982   100.0 %     96.7 %
total           98.3 %   5773   98.3 %    12079
=============  =======  =====  ========  ======  =========  ============

``pen_top.sv`` has four counted lines, all reached, and the packages have
none. The top-level tests alone reach ``pen_inact``, ``pen_dense`` and
``pen_gfinv`` on more than 95 % of their lines, and ``pen_scrub`` through the
profile memory. All 87 cover points of ``cover_points.tsv`` were hit by name,
among them the nine of CHECK decoding and the seven of RS CHECK decoding
(``c_rs_loc_one`` to ``c_rs_abort_location``).

Every unit is above 90 %, but three files are low within their units, as the
table below shows.

=====================  =======  =====  ========  ====  ========================
File                   Lines    Num    Branches  Num   Code not reached
=====================  =======  =====  ========  ====  ========================
``pen_jobq_exec.sv``    89.0 %    292   85.6 %     97  outcomes of the halt and
                                                       of errors at the end of
                                                       single phases (below)
``pen_peel_label.sv``   62.0 %     50   60.3 %    116  constant functions of
                                                       the multiplier trees
``pen_sched_rs.sv``     92.2 %    384   92.7 %    124  stops and late check
                                                       failures of the RS
                                                       program (below)
=====================  =======  =====  ========  ====  ========================

The functions of ``pen_peel_label.sv`` form localparams and shift amounts
from constants, so they are evaluated at elaboration only, like the macro
choice functions of section 3. They carry no exclusion in the RTL measured.

The code that no test reached on this RTL is listed in the table below, by
region, so that the list does not move with the lines above it. Files not
listed missed some branch arms only.

=========================  ====================================================
File                       Code not reached
=========================  ====================================================
``pen_jobq_exec.sv``       halt of the engine after a record write error while
                           a job ends its structure phase, its scratch check,
                           failed-segment marking, location or commit phase,
                           a stop or ECC error at the end of the RS inversion,
                           a stop, bus or ECC error at the end of
                           failed-segment marking, a bus or ECC error at the
                           end of a commit phase, and an ECC error in the
                           writing pass of a job that had not failed
``pen_jobq.sv``            state default of the load sequencer
``pen_jobq_cpl.sv``        error response to one beat of a record in a state
                           that no test reaches
``pen_gfinv.sv``           a stop of the inversion in any of its states, a
                           column without a pivot (the RS profiles are MDS),
                           and the state default
``pen_sched_rs.sv``        a stop of the RS program in its walk and read
                           states, a failing residual check met while the
                           program passes over the last erased segment of a
                           stripe or waits for a column, the clear state,
                           and the state default
``pen_sched_gen.sv``       state default
``pen_sched_walk.sv``      the second pass as the first or the starting walk
``pen_codemem_load.sv``    an uncorrectable pointer word or image beat during
                           a load, and its ECC_ERROR outcome
``pen_inact.sv``           command-ready default arm
``pen_peel_label.sv``      constant functions, as above
=========================  ====================================================

``halt_in_phase`` means to halt a binary job in its structure phase, but in
this run its job ended the structure phase before the record write error
arrived, so both of its halts were taken at the end of the data phase.

4.1 Tests added after the run
-----------------------------

Three top-level tests were added for the halts and stops of the first rows
of the table above: ``check_halt_location``, ``check_halt_commit`` and
``rs_abort_inversion``. Each passed seed 1 on the coverage build of the same
commit's RTL and with ``make top-run``, whose build binds the checkers of
``formal/sva``. On the coverage build they reached the halt in location,
the halt at the end of the commit, and stops of the RS inversion in its
column load, sweep and build states. They were not part of the ``make coverage`` run above. Merged with its
data by ``verilator_coverage --write`` and reported by the same steps, they
raise the figures below, and the other units do not change.

=====================  ==========================  ==========================
Unit or file           make coverage               with the added tests
=====================  ==========================  ==========================
pen_jobq               94.8 % lines, 93.0 %        96.6 % lines, 94.4 %
                       branches                    branches
``pen_jobq_exec.sv``   89.0 % lines, 85.6 %        93.2 % lines, 88.7 %
                       branches                    branches
pen_gfinv              98.9 % lines, 96.3 %        99.4 % lines, 97.4 %
                       branches                    branches
total                  98.3 % lines, 98.3 %        98.6 % lines, 98.4 %
                       branches                    branches
=====================  ==========================  ==========================

Six more top-level tests were added for the first row of the table above
and for an RS CHECK DECODE that lost only parity: ``halt_structure_end``,
``halt_scratch_check``, ``halt_mark``, ``commit_bus_error``,
``commit_ecc_error`` and ``rscheck_parity_no_scratch``. Seed 1 of each passed
on a coverage build of the top-level testbench, run by
``dv/coverage/run_top.sh`` on these six alone, and hit its new cover points
(``c_halt_structure_end``, ``c_halt_scratch``, ``c_halt_mark``,
``c_commit_bus_error``, ``c_commit_ecc_error`` and
``c_rs_check_parity_no_scratch``). Their line and branch figures were not
measured. ``make coverage`` now also runs the unit testbench of
``pen_sched`` (section 1). Its build and run were checked alone with ``make
cov-sched``, and no full ``make coverage`` run has included it yet.

4.2 Points of type-II hybrid ARQ
--------------------------------

The 26 points of type-II hybrid ARQ were measured with every other point by
the coverage stage of a ``.ci/run`` of commit ``549b81f``. That stage stopped
on the build of the ``pen_state`` testbench, because the checker of
``pen_state`` left the reserved bits of an entry word unread under
``-Wall``. Once that was waived (commit ``91345f7``), the ``pen_state``
source was run again on the same data and ``make cov-report`` passed, with
119 of 119 cover points hit. The table below gives the hits of the points of
the feature and the tests that reach them.

================================  ====  ===================================
Label                             Hits  Tests
================================  ====  ===================================
c_harq_bad_state                    28  harq_bad_state,
                                        harq_bad_state_header, harq_r2_r3,
                                        harq_abort_save, harq_reset_*
c_harq_resume_complete              48  harq_resume_complete,
                                        harq_chain_two_areas and more
c_harq_save_elim                    87  most harq_* tests
c_harq_save_erasures                21  harq_erasures_chain, harq_rs_chain,
                                        rs_keep_*, random_mix_harq
c_harq_bad_magic                     1  harq_bad_state
c_harq_bad_version                   1  harq_bad_state_header
c_harq_bad_kind                      1  harq_bad_state_header
c_harq_bad_elim_rs                   1  harq_bad_state_header
c_harq_bad_profile                   1  harq_bad_state_header
c_harq_bad_identity                  2  harq_bad_state,
                                        harq_bad_state_header
c_harq_bad_n                         2  harq_bad_state_header
c_harq_bad_k                         2  harq_bad_state_header
c_harq_bad_seg_size                  1  harq_bad_state
c_harq_bad_stride                    1  harq_bad_state
c_harq_bad_block_base                1  harq_bad_state
c_harq_bad_scratch_base              1  harq_bad_state
c_harq_bad_flags                     2  harq_bad_state
c_harq_bad_body_beats                1  harq_bad_state
c_harq_bad_gen_word                  5  harq_bad_state, harq_r2_r3,
                                        harq_abort_save,
                                        harq_reset_header_word,
                                        harq_reset_record
c_harq_bad_gen_crc                   5  as c_harq_bad_gen_word
c_harq_bad_gen_zero                  1  harq_bad_state_header
c_harq_bad_image_crc                 1  harq_bad_state
c_harq_resume_retry                  1  harq_crc_retry
c_harq_resume_nothing               28  harq_resume_nothing, harq_rs_chain,
                                        rs_keep_*, random_mix_harq and more
c_harq_outside_open_elim            16  harq_arrival_classes,
                                        harq_resume_nothing,
                                        random_mix_harq
c_harq_outside_open_erasures         2  random_mix_harq (seeds 1 and 2)
================================  ====  ===================================

The test names in the table come from runs of the tests of the feature
alone with these points. ``harq_bad_state`` and ``harq_bad_state_header``
reach each check that they corrupt on an image of their own chain. The loads
of ``harq_reset_*`` that end with BAD_STATE read an image that was never
written, which fails most checks together, magic included, so they count
only in ``c_harq_bad_state`` (the rule is given in ``doc/verification.rst``
section 4). ``harq_arrival_classes`` keeps an ELIM image only, so
``c_harq_outside_open_erasures`` rests on the two seeds of
``random_mix_harq``.

4.3 The RTL with type-II hybrid ARQ
-----------------------------------

The figures below were measured by the coverage stage of a whole
``.ci/run`` in a clean clone of commit ``43c7769``, the RTL with type-II
hybrid ARQ and its repairs (``make coverage COV_JOBS=4``). Every unit source
and all 283 top-level runs of ``tests.list`` passed and handed over their
data, ``dv/top/known_failures.list`` was empty, and 119 of 119 cover points
were hit. The target passed.

=============  =======  =====  ========  ======  =========  ============
Unit           Lines    Num    Branches  Num     Top lines  Top branches
=============  =======  =====  ========  ======  =========  ============
pen_regs       100.0 %    212  100.0 %       47    99.5 %     97.9 %
pen_jobq        96.6 %    920   93.9 %      297    96.6 %     93.9 %
pen_axi        100.0 %    450  100.0 %      191    99.8 %     99.5 %
pen_codemem     97.2 %    581   98.4 %      434    97.1 %     97.9 %
pen_peel        98.7 %   1578   98.1 %      482    98.2 %     97.9 %
pen_inact       99.2 %    128  100.0 %       39    99.2 %    100.0 %
pen_dense      100.0 %    104  100.0 %       61   100.0 %     98.4 %
pen_gfinv      100.0 %    472  100.0 %      188    98.9 %     97.9 %
pen_sched       98.3 %   1559   97.9 %      477    97.2 %     97.3 %
pen_xeng       100.0 %    856   99.0 %     1043    99.1 %     97.5 %
pen_edac       100.0 %     55  100.0 %      481   100.0 %    100.0 %
pen_state       99.8 %    656  100.0 %      260    99.8 %     99.6 %
common         100.0 %     64   96.9 %     1652   100.0 %     96.9 %
total           98.7 %   7635   98.1 %     5652
=============  =======  =====  ========  ======  =========  ============

Two files are below 95 % within their units: ``pen_jobq_exec.sv`` (93.3 %
of 418 lines, 88.0 % of 142 branches) and ``pen_peel_label.sv`` (62.0 % and
50.0 %, its constant functions as in section 4). The code that this run did
not reach was not listed region by region.

5 Running
=========

``make coverage`` prints the lcov summary, the unit table, the cover points
and the two checked figures of the whole RTL. It leaves its report in
``build/coverage/report``, as listed below.

=================  ==========================================================
File               Content
=================  ==========================================================
``merged.dat``     merged data of every source
``top.dat``        merged data of the top-level tests, read for cover points
``annotate``       annotated sources
``rtl.info``       lcov data of the RTL, all sources
``top.info``       lcov data of the RTL, top-level tests only
``html``           HTML pages of ``rtl.info``
``files.txt``      lcov file list
``summary.txt``    lcov summary of the whole RTL
``units.txt``      unit table
``covers.txt``     cover points with their hit counts
=================  ==========================================================

``COV_JOBS`` sets the number of top-level tests run at once (8) and
``COV_TIMEOUT`` the wall-clock limit of one test in seconds (1,800). ``lcov``
and ``genhtml`` come from the Debian package ``lcov``, which ``.ci/run``
installs.
