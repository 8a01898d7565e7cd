.. ===========================================================================
.. known_issues.rst : failing tests, missed targets and open points
.. ===========================================================================

==========================
Peniche-FEC known issues
==========================

1 Failing tests
===============

Every feature of the first release is in ``pen_top``. The top-level test
below fails for the reason given. It stays in ``dv/top/tests.list`` and is
listed in ``dv/top/known_failures.list``, so ``make test-top`` runs and
reports it without failing. The bitmap is read by software only after the
record, which is written after the second pass, but the transient beat is a
defect of the bitmap phase.

=====================  ========================================================
Test                   Reason
=====================  ========================================================
flip2_peel_var_late    An uncorrectable variable state word first read in the
                       bitmap phase makes the job fail, and the bitmap phase
                       is run again with ``failed``, so the record and the
                       final bitmap are as specified. The first pass has
                       already written the bitmap beat that holds the
                       unreadable word's bit, listing only that segment,
                       because ``pen_sched`` still writes bitmap beats after
                       an ECC error. The testbench rejects that write.
=====================  ========================================================

2 Targets
=========

The acceptance figures below were measured with ``make top-cycles`` (RS with
``make top-run TEST=accept_rs``, the same test line), built with
``TOP_TOOL=verilator``. The requirements' targets are unchanged.

=================  ===============================  ============  ==========
Measurement        Result                           Target        Status
=================  ===============================  ============  ==========
ira_decode         348,372 cycles                   800,000       met
ira_encode         463,224 cycles                   500,000       met
ira_recovery       996 of 1,000 (99.6%)             99%           met
rs_decode          127,157 cycles                   150,000       met
=================  ===============================  ============  ==========

The codeword error rate is measured on the RTL by ``make top-cer`` with
30 patterns a point, which resolves a rate no finer than 1 in 30. The
reference model gives the same table with more patterns (``make model-cer``).

3 Implementation
================

The items below were measured or found by reasoning and are not yet fixed.

* ``make synth`` meets 12.5 ns by the layout estimate of synthesis, but the
  netlist as written, before layout sizing and buffering, misses by up to
  4.6 ns on adders built as ripple chains to save area. ``make synth-speed``
  reaches 10.26 ns for ``pen_top``, and its netlist meets 12.5 ns with
  0.189 ns to spare on the segment address multiply of ``pen_sched_gen``.
* In the build of ``pen_codemem`` alone for speed, the netlist misses
  12.5 ns by 0.158 ns on the 40-bit image address of ``pen_codemem_load``
  (``cmd_r`` to ``req_addr_r``). The same path meets 12.5 ns in the build
  of ``pen_top`` for speed, and the layout estimate meets it in both.
* Place and route, hold timing, equivalence of the netlist and gate-level
  simulation have not been run.
* ``pen_dense`` holds 37,371 flops (pivot rows and transforms of 128 columns)
  and takes 4.30 mm² by ``make synth-pen_dense``, because every row must be
  reduced against every pivot row at once. The elimination matrix of
  ``pen_gfinv`` adds about 19,000 flops.
* The 8192 × 32 SRAM macro read takes about 9.4 ns at the slow corner, which
  leaves about 2 ns for the wrapper's row select and setup.
* ``pen_axi`` issues at most one read burst and one write burst every two
  cycles. This costs nothing for 16-beat bursts, but single-beat commands top
  out at half a beat a cycle.
* The descriptor fetch, the loader and the bitmap reader hold at most four
  read IDs each (``RD_SIDE_IDS``), so each reads at most 64 beats per memory
  round trip, about 0.37 beat a cycle at a 150-cycle latency, even when the
  data path is idle. A profile load takes correspondingly longer.
* The first CRC fetch after reset, and the first after every 255th data
  phase, waits up to 16,384 cycles for the clear pass of the CRC state RAM.
* ``pen_xeng`` reads the trailer beat on every CRC fetch of a last stripe, not
  only on the first, so last stripes run at about 0.7 beat a cycle.
* ``pen_peel`` resolves an IRA staircase at about 15 cycles an edge, because
  each link waits for the previous one. The structure phase of the team
  code's encode takes 21,554 cycles (``make test-peel``).
* The resolving check of every resolution takes a read-modify-write slot of
  the check pipeline to be marked as a pivot, so the team code's decode at
  ε = 0.40 runs at 2.90 cycles a peeled edge (``make test-peel``).
* The leftover pass reads the check state of every check until the rank
  equals the number of inactivations, so a rank-deficient phase reads all
  m checks. The forced pattern with 128 inactivations, whose checks hold
  129 erased variables each, takes 114,376 cycles (``make test-peel``).
* The dense step fetches one syndrome a transform bit, so it grows with the
  square of the rank, up to about 262,000 beats a stripe at 128 pivots with
  full transforms. Keeping the syndromes in symbol slots would cut this.
* A DECODE without RESTORE_PARITY that lost only parity segments still needs
  ``erased`` scratch slots and runs a data phase that writes nothing (design
  review case A7).
* The binary data phase executes one beat of one operation a cycle in
  ``pen_xeng``. The team code's encode spends 131,008 of its 363,774
  data-phase cycles on slot and store beats beside its 227,392 fetched beats,
  so it runs at 63% of the memory-bound rate.
* ``pen_jobq`` dispatches a coding job only after the previous coding job's
  record is written.

4 Verification
==============

* The formal proofs of the ``pen_axi`` read path and write order are bounded
  (11 and 10 cycles), ``pen_jobq`` has no proof, and the harness assertions of
  the proofs are not run in the simulator. ``doc/formal.rst`` lists the
  properties that have no concurrent twin in the RTL. The limit of
  ``RD_SIDE_IDS`` read IDs a side requester has no proof, because the proof
  did not finish reliably within the time limit. It is checked by an RTL
  assertion in simulation. ``pen_fifo`` is proved at DEPTH 1 to 8 only,
  while it is instantiated at 16 and 32 too.
* ``make coverage`` and ``make formal`` were last run on the design before
  ``pen_inact``, ``pen_dense``, ``pen_gfinv``, the scrubber and the running
  abort were integrated, so their figures do not cover those units at the
  top level. ``pen_dense`` alone reached 100% of lines and branches by its
  own coverage run.
* ``abort_data_16`` posts its ABORT while 16 data reads are outstanding. The
  ABORT's own descriptor read takes one of the 16 IDs, so the test checks
  only that data reads are still out when the ABORT is fetched.
* The ``flip*`` tests flip one chosen word of each RAM. For the record, the
  failed segments and the CRC state the choice rests on word layouts that
  the unit specification implies but does not state
  (``doc/verification.rst`` section 7.1).
* Counter saturation and an event in the same cycle as a clearing write are
  not tested.
* The harness generator of seed s + 1 repeats the draws of seed s one step
  later, so a test listed with consecutive seeds may run the same stimulus
  twice. ``random_mix`` has its own generator with a scrambled seed.
* ``random_mix`` draws its double flip in the symbol buffer only for
  segments of 256 bytes or more, because with shorter stripes every read of
  the flipped word can be forwarded past the RAM.
* ``pen_codemem``, ``pen_sched`` and ``pen_sched_rs`` have no testbench of
  their own and are tested at the top level only.
* The coverage exclusions of ``dv/coverage/exclusions.vlt`` are line ranges.
  An edit above a range moves the excluded lines until the range is updated.
  The lcov branch figure counts Verilator's coverage points per line and per
  parameter set of a module, not source branch arms (``doc/coverage.rst``).
* Mutant 15 of ``dv/mutants/mutants.tsv`` is proved equivalent with eqy
  (``dv/mutants/equiv``) rather than killed by a test. Mutants 3, 4 and 16
  are killed by assertions that restate a pipeline rule of their module.
* Mutant 34 is waived. It adds a prefix step that shifts a 128-bit vector by
  128, so ``pen_dense`` is unchanged, but an eqy proof of the whole unit
  (6,020 partitions) did not finish in 20 minutes.
* Mutant 37 (``||`` to ``&&`` in the write-back drop of ``pen_scrub``) is
  waived. The terms it weakens matter only when a load of the slot completes
  between the scrub read and its write-back, which needs the lookups to hold
  the RAM for a whole load. No test reaches that case. With mutant 34 this
  makes two waivers.
* The lines of mutants 27, 28 and 33 are gone from the RTL (the scheduler no
  longer has a FIFO of its own, and the generator and the dense reduction
  were rewritten), so ``make mutants`` reports them as line gone. Their rows
  stay in the table.
* Rows 31 to 35 of the dense unit were first run before the table holding
  them was committed.
