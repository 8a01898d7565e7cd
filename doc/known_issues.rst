.. ===========================================================================
.. known_issues.rst : failing tests, missed targets and open points
.. ===========================================================================

==========================
Peniche-FEC known issues
==========================

1 Failing tests
===============

No test is listed as a known failure, and ``dv/top/known_failures.list`` is
empty. On the release RTL ``make test`` passed 2,037 tests with none failed,
and on the RTL with errors-and-erasures decoding 3,547 with none failed, in
the ``.ci/run`` of a clean clone of commit ``df9fc92``. On the RTL with
type-II hybrid ARQ and its repairs it passed 9,113 tests with none failed,
in the ``.ci/run`` of a clean clone of commit ``43c7769``.


2 Targets
=========

The acceptance figures below were measured on the RTL of this branch with
``make top-cycles``, built with ``TOP_TOOL=verilator``, and are the same as
on the release RTL. The recovery measurement
runs its 1,000 patterns as eight shards, which the target sums. Every target
of the requirements is met.

=================  ===============================  ============  ==========
Measurement        Result                           Target        Status
=================  ===============================  ============  ==========
ira_decode         329,920 cycles                   800,000       met
ira_encode         460,326 cycles                   500,000       met
ira_recovery       998 of 1,000 (99.8%)             99%           met
rs_decode          127,476 cycles                   150,000       met
=================  ===============================  ============  ==========

The codeword error rate is measured on the RTL by ``make top-cer`` with
100 patterns a point, which resolves a rate no finer than 1 in 100. The
reference model gives the same table with more patterns (``make model-cer``).

3 Sign-off
==========

Every sign-off step of the requirements passes on the release RTL
(``syn/README.rst`` sections 3 and 4). On the RTL with the margin work,
before type-II hybrid ARQ, every unit whose RTL or ports changed since the
release was synthesized, laid out and proved again, and the netlist of
``pen_top`` was built, proved and simulated at gate level (``syn/README.rst``
sections 5.8 and 5.9). On the RTL with type-II hybrid ARQ every unit, with
``pen_state``, was synthesized, laid out and proved again, and the netlist of
``pen_top`` was built, proved and simulated at gate level (``syn/README.rst``
section 5.11).
The points below fall short of an aim of the project, not of a requirement,
or were not run.

* The netlist of ``pen_top`` for layout keeps less than the 1 ns of slack
  that section 1.1 of ``syn/README.rst`` aims at: 0.680 ns on the RTL with
  type-II hybrid ARQ (commit ``b0bdc32``), with 13 endpoints below 1 ns, the
  worst in the request register of ``pen_sched_resume`` and the label
  transform of ``pen_dense`` (``make synth-layout``). An earlier build of
  that feature's RTL kept 0.266 ns, after two attempts that gave −0.003 ns
  and 0.266 ns from −0.034 ns as integrated. Before the feature it kept 0.383 ns, with 26 endpoints below
  1 ns, the worst in the record cycle count of ``pen_jobq``. It has no negative slack.
  The wide adders of ``pen_jobq_cpl``, ``pen_jobq_fetch`` and
  ``pen_codemem_load`` that limited it before were rebuilt, and their paths
  now keep more than 1 ns, so ``pen_jobq`` (1.480 ns) and ``pen_codemem``
  (1.193 ns) meet the aim in their unit builds. Two attempts on ``pen_top``
  gave 0.568 and 0.180 ns, and the final RTL gave 0.383 ns, with the
  limiting endpoints in logic that did not change between the builds
  (``syn/README.rst`` sections 5.8 and 5.9). Synthesis builds each adder only
  as fast as its own estimate asks, so the slack of the whole block moves by
  tenths of a nanosecond with any change. ``pen_peel`` keeps 0.911 ns
  (``make synth-layout-pen_peel``), down from 1.284 ns, since its job port
  grew by the fields of type-II hybrid ARQ.
* The beat-FIFO-to-CRC path of ``pen_xeng_crc`` was not changed, because it
  keeps 2.282 ns in the unit build and 2.595 ns in ``pen_top``.
* The layout of ``pen_peel`` stopped at global routing on the RTL of this
  branch, because its wider job port moved the macro placer's arrangement.
  ``syn/config.mk`` raises its macro halo to 30 µm, with which ``make pnr``
  passed every check (``syn/README.rst`` section 5.9).
* ``pen_codemem`` keeps 0.177 ns and ``pen_xeng`` 0.158 ns of setup slack at
  the slow corner in their layouts, short of the 0.3 ns that the repairs aim
  at, and ``pen_peel`` keeps 0.004 ns of hold slack at the slow corner
  (``make pnr``, ``syn/README.rst`` section 5.11). The layout of
  ``pen_codemem`` needed its pin openings at the tile channels closed, and
  that of ``pen_peel`` its clock pin placed nearest its sinks, each after a
  failed run.
* The units were laid out on four commits (``syn/README.rst`` section
  5.11). Each unit's files and the shared packages are the same on its
  commit and on ``b0bdc32``, except the one assertion that ``pen_inact``
  gained, and that unit was laid out on both.
* ``xeng_claim_flip_once`` cannot run on the netlist, because it finds the
  stripe-claim RAM model by its RTL instance name, so the claim-word
  write-back is not exercised at gate level.
* The block is laid out unit by unit, because a layout of the whole block
  (about 650,000 cells and 85 macros) stopped after 46 minutes at the clock
  tree, with a die of 9.7 mm a side and hold repair at the flow's buffer
  limit with −3.23 ns left on input paths. Unit ports carry the budget of the
  block's ports. The routed netlist of the whole block was therefore neither
  timed nor proved.
* ``pen_codemem`` and ``pen_xeng`` are laid out with larger hold margins than
  the other units (0.9 ns and 0.5 ns instead of 0.2 ns), because paths into
  their registers and macros lost up to 0.65 ns of hold slack between the
  repair on global routes and the final extracted wires.
* The kit's DRC and LVS decks and gate-level simulation of the routed
  netlists were not run. Some cells of the SRAM macros' bit-cell kit
  (corners, edges and taps) are empty in the kit's own GDS, and so in the
  merged GDS, which a DRC or LVS run of the merged GDS would see.

4 Implementation
================

The items below were measured or found by reasoning and are not changed in
this release.

* ``pen_dense`` holds its pivot rows and transforms in flops (about 37,000)
  and takes 4.30 mm² by ``make synth-pen_dense``, because every row is
  reduced against every pivot row at once. The elimination matrix of
  ``pen_gfinv`` adds about 19,000 flops.
* ``pen_axi`` issues at most one read burst and one write burst every two
  cycles. This costs nothing for 16-beat bursts, but single-beat commands top
  out at half a beat a cycle.
* The descriptor fetch, the loader and the bitmap reader hold at most four
  read IDs each (``RD_SIDE_IDS``), so each reads at most 64 beats per memory
  round trip, about 0.37 beat a cycle at a 150-cycle latency, even when the
  data path is idle. A profile load takes correspondingly longer.
* The first read of a segment's last stripe fetches the trailer beat as a
  burst of its own after the payload burst, so a stream of 17-beat last
  stripes runs at about 0.88 beat a cycle (``make test-xeng``).
* ``pen_peel`` resolves an IRA staircase at about 15 cycles an edge, because
  each link waits for the previous one (check read, push, variable read and
  column lookup in series). The structure phase of the team code's encode
  takes 18,973 cycles (``make test-peel``).
* The leftover pass reads the check state of every check until the rank
  equals the number of inactivations, so a rank-deficient phase reads all
  m checks. The forced pattern with 128 inactivations, whose checks hold
  129 erased variables each, takes 91,786 cycles (``make test-peel``).
* The location phase of CHECK decoding takes about 16,300 cycles on the team
  code at ε = 0.40 with ideal lookup ports (``make test-peel``). The label
  RAM has one port, so the updates of the residual rows wait for the clear
  of all n words, each update takes two cycles, and the record walk reads
  the label of each record variable in series with the updates of the entry
  before it, which costs about four cycles an entry beside two an edge.
* A CHECK structure phase reads the check state of every check once more to
  list the residual checks, which adds about m cycles to the phase.
* The dense step fetches one syndrome a transform bit, so it grows with the
  square of the rank, up to about 262,000 beats a stripe at 128 pivots with
  full transforms. Keeping the syndromes in symbol slots would cut this.
* The binary data phase executes one beat of one operation a cycle in
  ``pen_xeng``. The team code's encode spends about 131,000 of its data-phase
  cycles on slot and store beats beside its 227,392 fetched beats, so it runs
  at about 63% of the memory-bound rate.
* After a residual check of a CHECK job with TRAILERS fails, each later stripe
  still makes every FETCH of a received segment that pass 1, the syndromes
  and the residual sums make, so a segment in several of these rows is read
  several times where one read would serve its claim and trailer compare.
  Only the length of the failing attempt is affected.
* When the failing residual check is seen after ``pen_sched`` has made a TEST
  of the next stripe, that stripe's residual sums are completed as well,
  because ``pen_sched`` does not know which stripe failed. ``pen_xeng``
  reports none of their failures.
* ``pen_jobq`` dispatches a coding job only after the previous coding job's
  record is written.
* The bitmap check pass reads the variable state of every segment once more
  before the bitmap is written, which adds n cycles to a job (2,048 for the
  team code).
* The equivalence references of ``pen_sched``, ``pen_codemem``, ``pen_gfinv``,
  ``pen_xeng`` and the whole block hold unknown values at the default of the
  select logic of registers that hold their value when no branch of an
  if-else chain or unique case is taken. Those proofs take unknown values as
  don't-care (``syn/README.rst``).

5 Verification
==============

* ``.ci/run`` misses its aims of 30 minutes of wall time and 200
  CPU-minutes on the RTL with type-II hybrid ARQ. A clean clone of commit
  ``43c7769``, run with an empty ``HOME`` on the 8-core machine with no other
  work running, took 39.9 minutes and 260.6 CPU-minutes (test 131.4,
  coverage 28.6, formal 14.8, mutants 85.0), where the RTL before the
  feature took 24.8 minutes and 185 CPU-minutes. A second whole run in the
  same conditions, of commit ``f1641da`` with the same RTL and tests, took
  38.2 minutes and 251.1 CPU-minutes. On a 2-core machine 250 to
  260 CPU-minutes need more than 120 minutes, the whole CI limit. The wall
  time is that of the coverage stage followed by the mutants stage, in
  which the eqy proof of mutant 63 took 26.4 minutes (2,181 CPU-seconds)
  while the test stage ran beside it.
* Two attempts cut the cost, and both are in that run. The six location
  tests of CHECK decoding use 64-byte segments, which took them from about
  1,300 CPU-seconds to a few tens. The Verilator builds of the coverage
  stage use Verilator's own C++ levels instead of ``-O2``, so a whole
  ``make coverage`` with an empty compiler cache, measured alone with two
  jobs, took 1,396 CPU-seconds instead of 1,904 with identical reports, and
  mutant 30 runs under a cycle watchdog of 25,000 cycles instead of
  1,000,000, which took the row from 416 to 14 CPU-seconds
  (``dv/mutants/run.sh 30``).
* Most of the remaining cost cannot be cut by the build. The top-level
  runs of ``make test-top`` took 120 CPU-minutes in that run, with eight
  jobs beside the coverage stage, and 101 CPU-minutes in an earlier
  measurement alone on two jobs. The 37 runs of type-II hybrid ARQ
  (``harq_*``, ``rs_keep_*`` and ``random_mix_harq``) took 8.3 of the 120.
  The simulator runs about 2,200 cycles a CPU-second, and a profile of
  ``ring_wrap`` put under 1% of it in the harness, so the harness's C++
  level does not change it. The heaviest runs are ``rscheck_one`` (two
  seeds), ``accept_encode``, ``rs_255_223``, ``random_mix_rscheck`` and
  ``accept_decode`` (``build/top/logs/cost.txt`` of the run). Of the 85
  CPU-minutes of ``make mutants``, the eqy proofs of mutants 63, 65 and 55
  took 36, 14 and 4, and rows 46 to 49 took about 200 CPU-seconds each,
  because ``make test-peel`` stops at its first failing test only after
  the earlier tests.
* In the run of commit ``b1fcd63`` the coverage stage failed on the branch figure of
  ``pen_sched`` (83.3 %), counted before the rule that counts each source
  position once. The rule was checked by ``make cov-report`` on the data of
  that run, not by a whole ``make coverage``.
* ``sched.bmc`` took 1,614 s of its 1,800 s limit in the run of ``b1fcd63``, under that
  load (279 s on an idle machine).
* The recovery measurement runs its 1,000 patterns only in ``make
  top-cycles``, and ``.ci/run`` keeps a sample of two patterns where it
  used to keep 30.
* The formal proofs of the ``pen_axi`` read path and write order are bounded
  (11 and 10 cycles), ``pen_xeng_fence`` is proved in full only at a depth
  of 2, and no proof shows that every job is eventually recorded. Properties
  that need a proof's own data pattern or memory model have no twin in
  simulation (``doc/formal.rst``).
* Mutant 34 is proved equivalent with eqy at 8 inactive columns, because
  ``pen_dense`` at 128 columns did not finish. The argument is the same at
  128 columns, but that size is not proved. Mutant 15 is proved equivalent
  at full size. Mutants 3, 4 and 16 are killed by assertions that restate a
  pipeline rule of their module.
* The lines of mutants 7, 18, 21, 26, 27, 28, 29, 33 and 42 are gone from
  the RTL, so ``make mutants`` reports them as line gone, and 57 of 66 rows
  remain live. The line of mutant 21 went with the dispatch changes of
  type-II hybrid ARQ in ``pen_jobq``.
  Their rows stay in the table. The line of mutant 29 went with the store
  flag of ``pen_sched_gen`` when CHECK decoding was added, so ``pen_sched``
  keeps one live row (30).
* ``dv/mutants/apply.py`` follows each row's line from the commit that
  recorded the row, by a line diff of its file, because the old text of rows
  2, 4, 14 and 36 occurs more than once in its file. It used to take the
  occurrence nearest the recorded line, which put row 4, and on earlier RTL
  row 14, on another line with the same text. Row 4 on its drawn line is
  killed by ``a_no_beat_after_error`` in ``make test-peel``. A row that is
  not yet committed is not run and fails the stage.
* Of the mutant rows of CHECK decoding (``doc/verification.rst`` section
  13.1), rows 49, 50 and 54 are killed by assertions, and whether the checks
  of the harness alone would catch them was not run. Row 55 is proved
  equivalent only for APB transfers that start after reset. A transfer held
  across a reset is refused by the other address checks whatever the flag,
  which ``reg_reset_held_access`` shows on the design but no proof covers.
* Mutant 62 of ``pen_sched`` is killed only by the unit testbench ``make
  test-sched``, because the top level never stalls the variable-state port
  in an RS data phase. That testbench covers RS DECODE data phases without
  TRAILERS or CHECK, commits, resets or aborts. Mutant 65 is proved
  equivalent under ``p_load_earlier_coding`` of the job queue checker. That
  the loader samples the slot busy vector only while the job queue waits for
  its load is an assertion of ``formal/sva/pen_jobq_load_sva.sv``, proved in
  the job queue tasks and bound into every top-level simulation. Its proof
  assumes that the loader's check state lies between the accepted request
  and its done, which the same checker asserts on the real loader in
  simulation only.
* ``abort_data_16`` posts its ABORT while data reads are outstanding. The
  ABORT's own descriptor read takes one of the 16 read IDs, so the test
  checks that at least two data reads are still out when the ABORT is
  fetched, not that 16 are.
* A reading of the tests finds three rules of the interface specification
  untested. An APB address whose two low bits are not zero (section 2.1) is
  never driven, because ``reg_access`` and the register unit testbench use
  word addresses only. The one wait state of an access held over a reset
  (section 2.3) is not counted, because ``reg_reset_held_access`` checks
  only PSLVERR and that nothing changed. No ENCODE that ends PARTIAL
  (section 6.1) is run, because the codes that the harness builds or loads
  for ENCODE jobs have parity columns of full rank.
* The harness does not poll JOB_STATUS while it judges trailer reads, so it
  judges a second read of a trailer beat within one attempt only until the
  job's first failing trailer has been read. After that, only the number of reads of each beat
  against the record's ``attempts`` is checked.
* A flip that lands between the bitmap check pass and the writing pass is
  not tested, because no port marks the moment. The check pass itself is
  tested (``sched_bitmap_check``).
* ``random_mix`` draws its double flip in the symbol buffer only for
  segments of 256 bytes or more, because with shorter stripes every read of
  the flipped word can be forwarded past the RAM.
* The registered list bases of ``pen_codemem_lookup`` rely on no lookup of
  a slot arriving between the write of its shape and the end of its load.
  The profile hazards of ``pen_jobq`` keep it so, and the assertion
  ``a_row_base_held`` checks it in simulation. No proof covers it.
* ``pen_codemem`` has no testbench of its own and is tested at the top level
  only, its profile identity included.
* The reference model predicts a CHECK job exactly only where the location
  does not depend on the basis of H' (section 12 of ``doc/verification.rst``).
  Two wrong segments with different error bytes in one stripe and a retry
  left get bounds only. The bound on wrong writes assumes that the job stays
  below both capacity limits while the retries are spent, judged with a
  margin of four inactivations a located segment, and it is void past
  300,000 searched sets.
* The model assumes no collision of label sums in the engine's basis, whose
  probability is near n / 2^32 for a single error.
* The model does not know when a job is stopped relative to its trailer
  reads. Its bitmap of a stopped job lists every source that fails its CRC
  in the last attempt, which is wrong for a stop that comes before that
  trailer is read, and a read error that it is told of is taken to come
  before every failing trailer of its attempt. The tests avoid both cases
  (``doc/verification.rst`` section 7).
* Two cover points of the test plan are measured through a condition on the
  nets between units rather than inside the unit ("determined variable
  depending on a free inactive one", "reset in the dense step"), as
  ``doc/coverage.rst`` says. The lcov branch figure counts Verilator's
  coverage points, merged by source position over instances, parameter sets
  and testbenches, not source branch arms.
* A CHECK job without trailers ends its attempt after the first failing
  stripe, but ``pen_sched`` may finish the stripe it is issuing first, and
  the interface specification does not say so. ``check_early_end_reads``
  allows one stripe after the failing one, on a code whose stripe program
  is long, and no other test checks which later stripes are read. With
  trailers, ``check_ee4`` checks that every trailer of a segment the attempt
  reads is read.
* ``check_two_mixed`` and ``random_mix`` with ``+check=1`` hold jobs with two
  wrong segments of different values in one stripe to the model's bounds
  only. For three of the four jobs of ``check_two_mixed`` the model's search
  of locations was cut short, so their bounds come from its closed rule
  (section 12 of ``doc/verification.rst``).
* The rule that a CHECK job writes block slots only by the COPY of its
  commit is proved in full on the operation generator of ``pen_sched`` at
  small sizes only, and on the whole unit for 15 cycles from reset. Both
  leave out RS jobs, so for the RS program the rule is checked in simulation
  only (``doc/formal.rst`` section 5). The job queue proofs hold for CHECK
  jobs on binary and RS profiles.
* In the ``make formal NPROC=2`` run on commit ``c35f27f``, on a machine
  with a load average of 13 to 30, ``secded.w128`` and ``sched.bmc`` reached
  the limit of 480 seconds then set for every task. The limit is now
  1,800 seconds, and on commit ``43c7769`` all 46 tasks passed in the
  whole ``.ci/run`` of that commit, the longest, ``sched.bmc``, in 466 seconds
  (``doc/formal.rst`` section 2). A machine loaded far more than that run
  could still reach the limit.
* A state-in image holds 14-bit segment indices and 12-bit ordinals, so at
  full size no flipped bit can put a body word past 16,384 segments or 4,096
  open variables, and ``harq_state_in_index_flip`` reaches the out-of-range
  header counts only. The dropped write of an out-of-range body word is
  exercised by the unit testbench of ``pen_peel`` built at 1,024 segments
  (``make test-peel``). A top-level build at that size ran the test once,
  outside ``make test``.
* A build with smaller capacities does not check a profile's segment and
  check counts against them. Such a profile is forbidden input for it (unit
  specification, section 1), and a job on it stops the simulation on the
  assertion ``a_job_fits``, as ``team_code`` does on the build at 1,024
  segments. ``make test`` runs the full-size build, which holds every code
  that a profile can describe.
* An ABORT that reaches the engine within a few cycles of its target's
  dispatch may find the target running rather than queued, so the target
  runs its first phase and writes a bitmap before its ABORTED record.
  Interface section 9 does not say which of the two a given cycle gives,
  so ``harq_abort_resume_structure`` places its ABORTs 100 cycles or more
  after the RESUME's descriptor read.
* The ABORT of an RS data phase meets an open chain of the RS program only
  while the program waits on the reads of a column, so
  ``rs_abort_data_chain`` slows the block's reads by 1,000 cycles to place
  its ABORTs there. Without the slowed reads the window is about two cycles.

6 Limits of errors-and-erasures decoding
========================================

These limits follow from the method (interface specification, section 10)
and are not faults of the design.

* One segment is located an attempt, and each located segment costs an
  attempt of the retry limit, shared with CRC failures. Errors in several
  segments are located one at a time only where the first failing stripe
  (binary) or its first non-zero byte (RS) holds one of them alone.
* An error in a segment that no residual check sees cannot be detected, and
  the segments decoded from it are written wrong with COMPLETE or PARTIAL.
  This is the case for every segment when the erasures leave no residual
  check (``residual`` 0 in the record, for example an RS job with e = n − k),
  and for a binary segment whose column of H' is zero, for example one
  reached only by pivot checks.
* Binary errors whose failing checks match the column of H' of a third
  segment, two binary segments with equal columns of H' (neither is
  located), and label sums that collide (probability near n / 2^32) can
  locate a wrong segment or none. A wrongly located segment is erased and
  the next attempt's residual checks decide. If they all pass, the block is
  written with wrong values.
* RS location needs s ≥ 3 residual checks. With s ≤ 2 a failing check ends
  ERRORS_DETECTED. With s ≥ 3 one wrong segment is located and two are never
  located wrongly on an MDS table, but three or more can be.
* Location reads the whole label RAM (binary, about 16,300 cycles for the
  team code at ε = 0.40) or every residual column of the recovery matrix (RS,
  1,490 cycles for RS (255, 223) with 10 erasures, ``make test-gfinv``).

7 Type-II hybrid ARQ
====================

Type-II hybrid ARQ (interface specification section 11) is built and passes
its top-level tests. The items below are limits of the design and of its
verification.

* The partial values that a kept state leaves in the scratch area carry no
  check beyond the memory's own ECC, so a corrupted value gives wrong
  segments with valid trailers (review row HQ4). ``harq_q_flip`` shows that
  the written segment is then wrong in exactly the flipped bit.
* KEEP and RESUME cannot be combined with CHECK, and ENCODE cannot keep a
  state: such descriptors end with BAD_DESCRIPTOR.
* A RESUME from an ERASURES image (RS profiles, and binary jobs with a
  capacity flag) is a full decode of the set without a valid value, so it
  reads every received segment again. ``make top-harq-cycles`` measures
  130,102 cycles for RS (255, 223) with 32 segments decoded (review row HQ7).
* A job with KEEP that the ring-error halt catches in its image write
  finishes the write and is then discarded without a record (interface
  specification section 8). Its image is then the live one, so the same job
  posted again ends with BAD_STATE, and software has to resume from its
  state-out image.
* The sign-off of the feature is not complete. No mutant rows were drawn
  over its code, and ``make coverage`` was run only inside ``.ci/run``
  (README). The formal proofs of ``pen_state``
  are bounded at 14 cycles from reset, which covers a clear and a load whose
  header fails but no whole save or load (``doc/formal.rst``), and the rule
  that a RESUME writes no work slot that state-in names is checked by the
  assertions of ``pen_sched_resume`` in simulation only.
* ``pen_sched`` grew from about 468,000 to 838,000 µm² in its unit build
  (``make synth-pen_sched``), mostly the vector and transform queues and the
  column rank table of the RESUME program, and ``pen_peel`` by about 29% of
  its cells, mostly the queues of the RESUME steps.
* The unit testbench of ``pen_peel`` runs its RESUME cases against a model
  of ``pen_inact`` and ``pen_dense``, so the real INACT_VROW path and the
  ``touched`` result are exercised at the top level only. The unit testbench
  of ``pen_sched`` leaves out RESUMEs from an ERASURES image, RS jobs with
  KEEP, ABORT during a RESUME and ECC errors on the record and variable state
  reads of the RESUME program.
* ``pen_inact`` passes at most one INACT_VROW every four cycles, so the
  arrival rows of a RESUME cost about four cycles each instead of the two
  that the units specification first estimated.
* Of the review rows, HQ9, HQ11, HQ12 and HQ13 have no directed test of
  their own, and HQ8, HQ10, HQ14, HQ15 and HQ16 are covered in part
  (``doc/design_review.rst``).
* ``random_mix_harq`` runs seeds 1 and 2 in the test list. Seeds 3 to 8 were
  run once: seed 3 drew no RESUME that adds a pivot, which the test reports
  as a failure of its own setup, and the others passed.
* With the descriptor fetch and the loader both stalled, the data path keeps
  eight read IDs, which sustain about 0.77 beat a cycle at a latency of
  150 cycles (units specification section 6.4). The state requester holds no
  ID during the data phase, so this limit is the same as before the feature.
