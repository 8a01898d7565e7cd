.. ===========================================================================
.. verification.rst : top-level test plan of the codec
.. ===========================================================================

==========================
Peniche-FEC verification
==========================

1 Top-level testbench
=====================

The top-level testbench is a C++ harness around one Verilated model of
``pen_top`` at full size. The same sources build with the simulator
(``$(SIM_VERILATE)``, the default) and with Verilator (``TOP_TOOL=verilator``).
Every run starts from random initial state (``--x-assign unique
--x-initial unique`` and ``+verilator+rand+reset+2``) with assertions on, and
every run has a cycle watchdog, so a hang fails the test.

Expected values come from the transaction-level model in ``dv/model`` and from
the harness itself, never from the design. The model is called once per
descriptor, when the descriptor is posted, with the memory image the engine
will read. The harness adds its own codeword for every block it builds and
checks written segments against it as well as against the model.

The parts of the harness are listed in the table below.

================  ==================  =======================================
Part              File                Function
================  ==================  =======================================
environment       tb_env.cpp          clock, synchronous reset, APB master,
                                      watchdog, reset-state checks
memory model      tb_env.cpp          sparse AXI slave with latency, jitter,
                                      reordering, interleaving, backpressure
                                      and error injection
processor model   tb_host.cpp         rings, descriptors, doorbell,
                                      completion by phase bit and interrupt,
                                      release through CQ_TAIL, write judge
codes and blocks  tb_host.cpp         code construction, codewords, trailers,
                                      erasure patterns
phase triggers    tb_ctl.cpp          job phases seen at the ports, flips
and word flips                        of one chosen SRAM word
tests             tb_tests_*.cpp      one named function a test
runner            run_tests.sh        list runs, known failures, tally
================  ==================  =======================================

1.1 Memory model
----------------

The memory model holds a sparse byte memory. Read data is sampled when the
read address is accepted and returned after 150 cycles by default, plus a
random jitter. Bursts of different IDs return in any order and their beats are
interleaved. Write responses have their own latency and jitter and return in
any order. Every ready and valid the model drives can be held low at random.
An error rule gives SLVERR or DECERR to reads or writes that overlap an
address range, optionally after a number of matching bursts and for a limited
count. A write with an error response is not applied. A slow rule adds latency
to reads that overlap a range, which holds a job in its profile or erasure
bitmap read. During reset the testbench can drive an APB write and every AXI
valid and ready input high, to show that no transfer is taken.

1.2 Processor model
-------------------

The processor model writes descriptors into the submission ring and rings the
doorbell. It consumes records either by polling the phase bit of the next
entry in memory, or on the interrupt by reading ``IRQ_STATUS`` and
``CQ_HEAD``, or both. Records are released by writing ``CQ_TAIL`` as soon as
they are read, or held back to fill the ring.

2 Checks on every run
=====================

The checks below run in every test. A violation fails the test that saw it.

==========================  ==================================================
Check                       Rule
==========================  ==================================================
segment values              every byte written to a block equals the model's
                            predicted final value and the harness codeword,
                            trailer beats included
permitted writes            every write lands in a predicted segment, the
                            unrecovered bitmap, the scratch area of a running
                            job or a released completion entry
recovered set               after a COMPLETE or PARTIAL record every predicted
                            segment holds its value, and the unrecovered
                            bitmap equals the model's
records                     every job completes exactly once, in sequence
                            order, with the model's fields (cycles and phase
                            aside), reserved bits zero, phase bit as expected
record order                beat 1 of a record is issued after the response
                            of beat 0, and beat 0 only after every write of
                            the job has its response
completion ring             no write to an entry that software holds, at most
                            size − 1 entries in use
AXI transfers               16-byte beats, INCR, cache 0011, prot 000,
                            aligned, no 4 KiB crossing, at most 16 read and 64
                            write beats, WLAST on the last beat only
AXI concurrency             at most 16 reads and 8 writes outstanding, one ID
                            per outstanding transaction, write IDs 0 to 7
AXI ordering                no read or write overlaps an outstanding write,
                            write data leads its address by one burst at most
AXI handshakes              valid and payload hold until ready, RREADY and
                            BREADY high out of reset
APB                         every access completes with zero wait states
reset                       from the second reset cycle on, no valid, ready,
                            PREADY or interrupt is high
trailer reads               within one attempt of a coding job no trailer beat
                            of a segment, and no beat of an RS segment, is
                            read twice, and no such beat is read more often
                            than the record's ``attempts``
bitmap writes               every unrecovered bitmap beat holds its final value
                            and is written once in a job
==========================  ==================================================

The attempts of a job are not visible at the ports. A new attempt can only
follow a CRC failure, so the trailer read check counts a beat as read again
in the same attempt unless a trailer that fails its CRC (against the payload
in memory) has been read since the beat's previous read. The block reads are
those of the oldest coding job that has not yet issued a bitmap write,
because coding jobs run one at a time and the bitmap follows the data phase.

3 Tests
=======

Each test is a named function of the harness, run as
``simv +test=NAME +seed=N``. The seed is scrambled (splitmix64) before any
generator of the harness starts from it, so that neighbouring seeds draw
unrelated stimulus. The tests and what each checks beyond section 2
are listed in the table below.

==============================  =======================================================
Test                            Checks
==============================  =======================================================
reg_reset                       ID in the first cycle after reset, reset value of
                                every register, ``sw/pen_regs.h`` offsets, fields and
                                reset values against the interface specification
reg_access                      byte strobes, read-only and unmapped addresses, ring
                                size limits, ring writes refused while enabled, index
                                reset on ring writes, W1C and WC registers
enable_idle                     STATUS.IDLE and BUSY through enable and disable
stats_counters                  every statistics counter after a known sequence (one
                                job of each outcome but PARTIAL, a CRC retry, a bus
                                error, corrected words in the profile memory and an
                                uncorrectable word in the symbol engine) against the
                                sums of the predicted records, per-source SEC-DED
                                counters against their totals, clear of one counter
load_profile                    LOAD_PROFILE of a small binary code, PROFILE_VALID
decode_small                    three peelable DECODEs of a (64, 32) code, no trailers
decode_small_trailers           the same with trailers and backpressure
encode_small                    ENCODE of a (64, 32) IRA code with and without trailers
no_erasures                     DECODE with no erasures reads nothing of the block
ring_wrap                       40 jobs through rings of 16 entries, records by phase
                                bit and interrupt
cq_full                         completion ring full: 15 records, CQ_HEAD stops,
                                eight contexts held, recovery on release
bad_descriptor                  every rule of the descriptor check, STAT_FAILED
profile_invalid                 job on an empty slot, each image rule, pool conflicts
multi_profile                   four slots, a reload beside a running job on another
                                slot, a reload in place followed by a DECODE
segment_sizes                   T of 16, 256, 1,024, 4,096 and 65,536 with strides
                                whose stripes cross 4 KiB
restore_parity                  RESTORE_PARITY on and off, with and without trailers
partial                         erasure patterns that stop peeling, PARTIAL
inactivation                    patterns that need inactivation, full rank and rank
                                deficient (a free inactive variable)
back_to_back                    six DECODEs on one profile
back_to_back_inact              five DECODEs with inactivations after each other
scratch_small                   SCRATCH_TOO_SMALL with one slot short, COMPLETE with
                                exactly enough
team_code                       ENCODE and DECODE of the (2,048, 1,024) IRA code
cap_erasures                    ENCODE beyond 4,096 parity segments that peels and one
                                that does not, DECODE beyond 4,096 erasures
desc_read_error                 descriptor read error gives BUS_ERROR with opcode 0
                                and tag 0, the next job runs
record_write_error              ring error, interrupt, CQ_HEAD held, recovery by
                                disable and enable
data_read_error                 SLVERR, and DECERR with trailers, on a read that feeds
                                a store
slverr_stripe3                  SLVERR in stripe 3 without trailers, T = 1,024
crc_last_read                   CRC failure on the trailer read last, with one retry
                                and with none (CRC_ERROR)
crc_retry_jitter                CRC retries with write-response jitter of 300 cycles
commit_fence                    one erased segment, T = 256, trailers, 600-cycle write
                                responses, so the commit copy meets its own store
judge_selfcheck                 one read of a received segment is silently corrupted,
                                and the write checks must report the wrong segment
cq_cross_4k                     completion ring at 0x10, records crossing 4 KiB
ecc_single_*                    single-bit flips in profile, peel and symbol-engine
                                RAMs: result unchanged, STAT_ECC_CE and its interrupt
ecc_double_*                    double-bit flips: ECC_ERROR, STAT_ECC_UE, profile slot
                                invalidated for a profile RAM
reset_mid_decode                reset with reads and writes outstanding, APB access in
                                the first cycle after, fresh job completes
abort_queued                    ABORT of a queued job, its block is never read
abort_done                      ABORT of a completed and of an unknown job, NOT_FOUND
nothing_determined              every segment erased: nothing determined, no segment
                                read, PARTIAL with every source bit listed
abort_running                   ABORT with 16 reads in flight, shortly after reset
abort_structure_team            ABORT in the structure phase of the team code: no
                                segment read, every source bit listed
abort_data_16                   ABORT posted while 16 data reads are in flight, then a
                                job that has 16 reads in flight again
abort_load_body                 ABORT of a load while its body is read: ABORTED, slot
                                invalid, DECODE on it refused, reload and decode
scrub_single                    single-bit flips in every word of a valid slot are
                                corrected in the RAM and counted once each
scrub_unwritten                 scrubbing from power-up, during a large load and with
                                double-bit flips just outside the valid ranges: no
                                SEC-DED event
scrub_double                    double-bit flip found by the scrubber in a data phase:
                                ECC_ERROR, an overlapping load is refused while the
                                job runs and accepted once it has completed
reset_load,                     reset during a profile load, the erasure bitmap read,
reset_bitmap,                   the structure phase, the data phase with 16 reads in
reset_structure,                flight, the commit copies and the record write, with
reset_data,                     an APB write and all AXI inputs driven during reset:
reset_commit,                   gated outputs low from the first reset cycle, every
reset_record                    register at its reset value, an access in the first
                                cycle after reset, PROFILE_INVALID on the old slot,
                                sequence numbers from 0 and a correct next job
abort_bitmap,                   ABORT of a running DECODE during a slowed erasure
abort_commit                    bitmap read and during the commit copies: target
                                ABORTED in order, ABORT COMPLETE, bitmap of all k bits
                                before the data phase and of the erased source
                                segments after it, no segment read later than 200
                                cycles after the ABORT arrives, and the next job
                                reaches 16 reads in flight
abort_reload                    ABORT of a running reload of a valid slot: slot
                                invalid, a DECODE on it PROFILE_INVALID, reload and
                                DECODE, next job at 16 reads in flight
fetch_during_data               a descriptor posted while the data phase holds 16
                                reads is read within four read latencies, right after
                                reset and (``_warm``) once the CRC state clear pass
                                has ended
flip1_*, flip2_*                single and double flip of one chosen word of each RAM
                                (section 7.1): single corrected with the job as
                                predicted, STAT_ECC_CE and its interrupt, double
                                ECC_ERROR with STAT_ECC_UE, slot invalid only for
                                profile RAMs
stats_sequence                  every statistics counter against the testbench tally
                                after loads, DECODEs with and without RESTORE_PARITY,
                                a PARTIAL, an ENCODE, a CRC retry and a CRC_ERROR, a
                                read and a bitmap write error, a corrected profile
                                word, an uncorrectable variable state word and a
                                queued ABORT, only those two SEC-DED sources counting,
                                clear by any write whatever its strobes, counting
                                from zero after
random_mix                      a stream of 36 steps (28 with inactivation and RS
                                jobs) over four slots: loads and reloads, DECODE with
                                and without RESTORE_PARITY, ENCODE, queued ABORTs, bad
                                descriptors, short scratch, 0 to 5/4 of the parity
                                count erased, T from 16 to 4,096 with random strides,
                                trailers with CRC corruption and retry limits, SLVERR
                                or DECERR on reads and on bitmap writes, single flips
                                in the reorder buffer, double flips in the symbol
                                buffer, jitter and backpressure, and one reset at a
                                random point with transfers outstanding (with an APB
                                write and all AXI inputs driven during it on half the
                                seeds), an access in the first cycle after it, fresh
                                rings and profiles and the rest of the stream. The
                                counters are checked against the records since the
                                reset, and the test fails unless the stream drew a
                                read error response, a single and a double flip and an
                                ABORT
ml_deficient                    more erasures than parity on a (200, 100) code,
                                rank deficient with a partly determined source set,
                                with and without trailers and RESTORE_PARITY
ml_free_dependent               directed case of a free inactive variable and two
                                determined variables that depend on it
ml_inact_128                    128 inactivations, COMPLETE with rank 128
ml_inact_129                    129th inactivation: CAP_INACT, iterative result only
ml_cap_erasures                 DECODE of 4,198 erasures with RESTORE_PARITY and
                                trailers, CAP_ERASURES with a partial result
ml_crc_last_read                CRC failure on the trailer read last in a job that
                                inactivates, retry with the larger erasure set
ml_reset_dense                  reset while a syndrome store of the dense step is
                                outstanding, then a job with inactivations
ecc_single_inact                single-bit flips in the coefficient RAM of
                                ``pen_inact``: result unchanged, STAT_ECC_CE
ecc_double_inact                double-bit flips there: ECC_ERROR, all k bits set,
                                nothing written
rs_15_11                        0 to n − k + 1 erasures of RS (15, 11) among parity,
                                sources or both, root and systematic tables, trailers
                                and RESTORE_PARITY on some jobs, T = 272
rs_64_56                        the same for RS (64, 56)
rs_40_8                         the same for RS (40, 8)
rs_255_223                      the same for RS (255, 223), T = 32
rs_encode                       ENCODE of the four RS codes in both table forms
rs_crc_last_read                CRC failure on the trailer read last, with one retry
                                and with none
rs_slverr_stream                SLVERR on stripe 2 of the middle received segment of
                                RS (255, 223), T = 1,024
rs_reset_inversion              reset 2,000 cycles after the erasure bitmap read of
                                32 erasures, then a fresh RS job
review_undetermined_member      directed (32, 16) codes in which a peeled variable
                                that is not determined feeds a later determined
                                entry, or the syndrome of a leftover row, with and
                                without trailers
review_zero_clear_after_reset   first coding job from power-up RAM contents, with a
                                record entry whose other variables are all
                                inactive: PARTIAL, no SEC-DED count or interrupt
review_failed_bitmap            CRC failure of source 7 on the last data read with
                                retry limit 0: CRC_ERROR, block unchanged, bitmap
                                lists 5 and 7. SCRATCH_TOO_SMALL with erased
                                sources, with and without trailers
review_abort_record             ABORT fetched while write responses of the target's
                                bitmap, then of its record, are held: NOT_FOUND,
                                and the next DECODE completes
review_parity_only              DECODE of parity-only erasures without
                                RESTORE_PARITY: COMPLETE with 0 slots and with
                                e + r slots, nothing read or written
review_scratch_undetermined     DECODE with every segment erased and 0 scratch
                                slots: nothing determined, so PARTIAL with no
                                segment read or written and all k bits set
parity_only_decode              DECODE of parity-only erasures without
                                RESTORE_PARITY and with 0 scratch slots, with and
                                without trailers, on a binary code that needs
                                inactivation, a peeling binary code and RS (15, 11)
                                with all and with two parities erased: COMPLETE
                                with recovered, restored, unrecovered and CRC
                                failures 0, attempts 1, inactivations and rank of
                                the structure phase, a zero bitmap, no read of the
                                block although a received trailer is bad, and no
                                write. The same erasures with RESTORE_PARITY read
                                the block and restore every erased parity
undetermined_decode             DECODE that determines nothing with 0 scratch
                                slots, with and without trailers: every segment of a
                                binary block erased, and n − k + 1 RS erasures
                                with a source among them: PARTIAL listing every
                                erased source, attempts 1, no CRC failure although
                                a received RS trailer is bad, no read or write of
                                the block
crc_epoch_wrap                  270 identical trailer DECODEs of a (32, 16) code
                                with T = 16, four in flight, then a reset and 8
                                more. Each job's cycles from its erasure bitmap
                                read to its record are printed on a ``MEASURE``
                                line. No job may exceed the median of the jobs that
                                are not first after a reset by more than twice
                                their spread between the 10th and 90th
                                percentiles (at least 16 cycles), which holds the
                                first trailer job after each reset and every job
                                past a CRC state epoch wrap to the same time as
                                the others
accept_decode                   IRA decode at ε = 0.40, T = 1,024, trailers
accept_encode                   IRA encode, T = 1,024, trailers
accept_recovery                 whole-block recovery at ε = 0.44, T = 16
accept_rs                       RS (255, 223) with 32 erased 1,024-byte segments
==============================  =======================================================

3.1 Maximum-likelihood and RS tests
-----------------------------------

Every test of maximum-likelihood decoding compares ``inactivations`` and
``rank`` of each record with the model. After the record, the test reads the
block back. Every segment that the rank rule determines and the job must
write holds its codeword value and trailer, every other segment is as it was
before the job, and the unrecovered bitmap lists exactly the erased sources
that were not written. After a failure an erased segment may hold its final
value in part.

The code ``inact_cap_448_256`` of ``dv/tests/cases`` is built by
``dv/gen/gen_codes.py`` for the capacity tests. Erasing sources 1 to 136 and
240 to 247 needs exactly 128 inactivations, and erasing source 0 as well
needs a 129th. Both erased sets are of full rank.

In RS tests, no beat of the block is read twice in an attempt, nothing
outside a payload and its trailer beat is read, and a received segment is
read whole when its column of the model's recovery matrix is not zero for a
computed target. A segment whose column is all zero is not read, and a job
with no erasures, or with more than n − k, reads nothing of the block. After
a CRC retry the recovery matrices of both erased sets are taken, and a beat
may be read once an attempt. Each RS test writes four byte columns of
every job, received and as the model completes them, to
``build/top/logs/reedsolo_NAME_SEED``. ``make test-top`` then decodes them
with reedsolo (``dv/check/check_reedsolo.py``) and counts one result a test.
The packages of ``dv/requirements.txt`` must be installed for this, and a
missing package fails the check.

The SRAM flip tests cover ``pen_inact`` but not ``pen_dense``, because the
pivot rows and transforms of ``pen_dense`` are flops and it has no RAM.

3.2 Directed record and scratch tests
-------------------------------------

The directed tests of this section build (32, 16) IRA codes whose first two checks are
given whole, and remove the erased variables from every other check. Before
the job is posted, each test checks that the model gives the intended
inactivations, rank and determined set, and a test that cannot set up its
case fails. The lowest erased variable is inactivated first when the ripple
is empty.

The directed codes are listed in the table below.

=============================  ============================  ========  =====  ====  ==========
Test                           First two checks              Erased    Inact  Rank  Determined
=============================  ============================  ========  =====  ====  ==========
review_undetermined_member     {0,1,8,16} {0,1,2,9,16,17}    0, 1, 2   1      0     2
review_undetermined_member     {1,2,8,16} {0,1,2,9,16,17}    0, 1, 2   2      1     0
review_zero_clear_after_reset  {0,16} {0,2,9,16,17}          0, 2, 16  1      0     2
review_failed_bitmap           {5,7,16} {3,16,17}            5, 16     0      0     5, 16
=============================  ============================  ========  =====  ====  ==========

``review_failed_bitmap`` first decodes a clean copy and fails unless source 7
holds the trailer read last. ``review_abort_record`` holds every write
response (``b_valid`` 0) from the moment the target's bitmap or record write
is seen until 300 cycles after the ABORT descriptor is read.

4 Cover points
==============

The cover points below are reached by the tests named beside them. They are
checked by the tests' own assertions, not by a coverage database.

========================================================  ====================
Cover point                                               Test
========================================================  ====================
APB access in the first cycle after each reset            reg_reset,
                                                          reset_mid_decode
both ring wraps, phase bit flip                           ring_wrap,
                                                          cq_cross_4k
completion ring full and released                         cq_full
record crossing 4 KiB                                     cq_cross_4k
every descriptor rule, every image rule                   bad_descriptor,
                                                          profile_invalid
load beside a running job, reload in place                multi_profile
no erasures, no data reads                                no_erasures
parity-only DECODE, binary and RS, no data phase          parity_only_decode,
                                                          review_parity_only
DECODE determining nothing, binary and RS, trailers       undetermined_decode,
                                                          review_scratch_undetermined
first trailer job after reset, job past an epoch wrap     crc_epoch_wrap
reset at a random point of a mixed job stream             random_mix
peeling stops, rank deficient, free inactive variable     partial,
                                                          inactivation
exactly 128 inactivations, and the 129th                  ml_inact_128,
                                                          ml_inact_129
more than 4,096 erasures                                  cap_erasures,
                                                          ml_cap_erasures
more erasures than parity, rank deficient                 ml_deficient
determined variable depending on a free inactive one      ml_free_dependent
reset in the dense step and in the RS inversion           ml_reset_dense,
                                                          rs_reset_inversion
RS with 0, n − k and n − k + 1 erasures                   rs_15_11, rs_64_56,
                                                          rs_40_8, rs_255_223
CRC failure on the last data-phase read                   crc_last_read,
                                                          ml_crc_last_read,
                                                          rs_crc_last_read
overlapping writes and reads held by the fence            commit_fence,
                                                          crc_retry_jitter
error response on each requester                          desc_read_error,
                                                          record_write_error,
                                                          data_read_error
abort with 16 reads in flight                             abort_running,
                                                          abort_data_16
no read ID or buffer region lost after an abort           abort_data_16,
                                                          abort_load_body,
                                                          abort_reload
reset in each job phase                                   reset_*
abort in each job phase, of a running load and reload     abort_*
one chosen word of every RAM, single and double flip      flip1_*, flip2_*
uncorrectable state word found in the bitmap phase        flip2_peel_var_late
SEC-DED correction and detection in four units            ecc_*
scrubber correction and write-back                        scrub_single
scrubber skips unwritten words and slots being loaded     scrub_unwritten
slot lost to the scrubber during a data phase             scrub_double
========================================================  ====================

5 Acceptance measurements
=========================

The targets are those of the requirements, on the 150-cycle memory model with
150-cycle write responses. ``make top-cycles`` runs the measurements below and
prints one ``MEASURE`` line each. The record's cycles field covers dispatch to
record. The structure phase is not visible at the ports as such. For the
decode, the cycles from the erasure bitmap read to the first segment read
stand for it, and are printed on an ``ira_decode_phase`` line, and on an
``rs_decode_phase`` line for the RS decode.

===================  =============================================  ==========
Measurement          Case                                           Target
===================  =============================================  ==========
ira_decode           (2,048, 1,024) IRA, ε = 0.40, T = 1,024,       800,000
                     trailers                                       cycles
ira_encode           the same code, ENCODE                          500,000
                                                                    cycles
ira_recovery         1,000 seeded patterns at ε = 0.44, T = 16      99 %
rs_decode            RS (255, 223), 32 erased, T = 1,024            150,000
                                                                    cycles
===================  =============================================  ==========

``make test-top`` runs the same measurements, with ``accept_recovery`` on a
sample of 30 patterns to keep the run short under the simulator. The sample
checks the same 99 % rate but is not the acceptance figure.

6 Running
=========

The make targets of the top-level testbench are listed below. All of them
build the harness once, into ``build/top/obj_sim`` or
``build/top/obj_verilator``.

=====================================  =======================================
Target                                 Action
=====================================  =======================================
``make test-top``                      every test of ``dv/top/tests.list``,
                                       one line a test, then
                                       ``N passed, M failed``
``make top-run TEST=name SEED=n``      one test, extra plusargs in ``ARGS``
``make top-cycles``                    the acceptance measurements
=====================================  =======================================

A test listed in ``dv/top/known_failures.list`` is run and reported as a
known failure with its reason, and does not fail the target. The list is
mirrored in ``doc/known_issues.rst``.

7 Decisions of the testbench
============================

Where the specification leaves a choice, the testbench decides as follows.

* The cycle in which ``i_rst_n`` falls is not checked for quiet outputs,
  because a synchronous reset acts only at the next clock edge.
* A descriptor read error is tested with one descriptor posted at a time, so
  the failing burst holds exactly one descriptor.
* ``attempts``, ``inactivations`` and ``rank`` are compared with the model
  except after an ABORT or an uncorrectable SRAM word, where they depend on
  timing.
* Segments are written by the model's prediction only when it marks its
  writes as required. After a failure the written segments are only checked
  for their values.
* Statistics and interrupt status are read 16 cycles after the record is
  seen, because the specification does not fix when a counter moves relative
  to the record's write response.
* A received RS segment whose recovery-matrix column is zero for every
  computed target may be skipped or read whole. The specification fetches a
  segment whose column "is not all zero" and does not say whether targets
  that are not computed count.
* The reset of ``ml_reset_dense`` is applied while a store to a syndrome
  slot (``erased + s``) of stripe 1 or later is outstanding. The reset of
  ``rs_reset_inversion`` is applied 2,000 cycles after the erasure bitmap
  read is accepted, while no segment has been read, which lies inside the
  recovery matrix build of 32 erasures.
* The coefficient RAM is flipped once the word of the last inactivated
  ordinal changes, which is its ``INACT_UNIT`` write. The word address is
  taken to be the ordinal.
* After an ABORT of a running job or an uncorrectable SRAM word, the
  unrecovered bitmap is expected to list every erased source segment, since
  no segment counts as written. When the uncorrectable word stops the
  structure phase, the erasure set counts as unknown and all k bits are
  expected.
* An ABORT of a running job is expected to stop its segment reads within
  200 cycles of the ABORT descriptor's read data, and a descriptor posted
  beside a data phase to be read within four read latencies. The
  specification gives neither bound, and both follow from the round-robin
  grant of read IDs with pipeline slack.
* The gather buffer flip ends with the first write of the job, to a segment
  or to scratch, because the bitmap beat passes through the same buffer. Whether a bitmap beat found
  uncorrectable there is written is not stated (the bitmap is written for
  every dispatched job, and an uncorrectable word is never written), and
  the engine sends it with zero strobes.
* Counter saturation at 0xFFFFFFFF and an event in the same cycle as a
  clearing write are not tested, because neither can be reached or timed
  from the ports in a simulation of practical length.
* ``random_mix`` leaves out erasure patterns that need inactivation, which
  wait for pass 2 of the data phase, and RS jobs (section 8). The plusargs
  ``+ml=1`` and ``+rs=1`` add them, ``+abort_running=1`` adds ABORTs of the
  running job, ``+reset=0`` leaves out the reset, and ``+jobs=N`` sets the
  stream length (36 steps by default, about two minutes of simulation). A
  fault kind not yet drawn is preferred in the second half of the stream.

7.1 Chosen SRAM words
---------------------

Each ``flip*`` test flips one word that the job is bound to read, chosen from
the layouts of the unit specification. The words and the moment of the flip
are listed in the table below. A sticky flip is applied again after every
write of the word until the given end, so that every read in that window
sees it. The single-bit variant shows that the word was read, through
``STAT_ECC_CE``.

==================  =========================  ===================  ==========
RAM                 Word                       Flipped              Bitmap on
                                                                    ECC_ERROR
==================  =========================  ===================  ==========
column edge pool    P + colptr[v], v the       before the job       all k
                    first erased variable
row edge pool       P + rowptr[c], c the       before the job,      erased
                    check of record entry 0    T = 1,024            sources
pointer pool        Q + v, v as above          before the job       all k
variable state      v, first erased source     first segment read   erased
                                                                    sources
variable state,     the same                   once every written   erased
late                                           segment has its      sources
                                               write issued,
                                               T = 256
check state         c as above                 sticky, erasure      all k
                                               bitmap read to
                                               first segment read
queue and record    0 (record entry 0)         first segment read,  erased
                                               T = 1,024            sources
failed segments     a segment other than the   first segment read   all k
                    one failing its CRC        of attempt 1
symbol buffer       lane 0 word 0 (slot 0,     sticky, data phase   erased
                    beat 0)                                         sources
CRC state           first received segment     sticky, data phase   erased
                    read                                            sources
write gather        0                          sticky, first        erased
buffer                                         segment read to      sources
                                               first write
reorder buffer      0 (ID 0, beat 0)           sticky, data phase   erased
                                                                    sources
coefficient         ordinal of the first       sticky, structure    all k
vectors             inactivated variable       phase
recovery matrix     8 j, j the first received  first segment read   erased
                    segment with a non-zero                         sources
                    column
==================  =========================  ===================  ==========

The edge and pointer words follow the pool layout of the unit specification.
The first variable inactivated is the lowest erased variable that plain
peeling leaves unresolved. Record entry i is taken to be word i of the queue
and record RAM, and segment v to be word v of the failed-segment and CRC
state RAMs, which the specification implies but does not state.

8 Status
========

The runs below were made on the committed RTL, with every unit in
``pen_top``. Known failures are the tests of ``dv/top/known_failures.list``,
which run in every ``make test`` and are reported without failing it.

==========================================  ===============================
Run                                         Result
==========================================  ===============================
``make test`` in ``.ci/run``, clean clone   1,967 passed, 0 failed: axi 17,
                                            dense 96, edac 5, gfinv 142,
                                            peel 228, xeng 24, model 1,309,
                                            top 146 with 1 known failure
                                            (flip2_peel_var_late)
``make top-cycles TOP_TOOL=verilator``      decode 348,372 cycles, encode
                                            463,224 cycles, recovery 996 of
                                            1,000 at ε = 0.44
``make top-run TEST=accept_rs``             127,157 cycles
==========================================  ===============================

The acceptance figures of ``make top-cycles`` are given in the README and in
the known issues. ``make coverage`` and ``make formal`` were not run on the
integrated RTL.

9 Dense elimination unit testbench
==================================

``make test-dense`` drives ``pen_dense`` alone from a C++ harness
(``dv/units/dense``) and compares it with the model's dense elimination
(``DenseElim`` in ``dv/model/pen_model_dense.cpp``), which the structure phase
of the model uses as well. Every run starts from random flop state with
assertions on. Rows and tests are offered with random gaps and hold their
payload until accepted. Each system the harness runs is written to
``build/dense/systems.txt``, and ``dv/check/check_dense.py`` checks the
model's rank, its determined columns and every test result on it with galois.

The harness checks the rules below in every case.

==================  ==========================================================
Check               Rule
==================  ==========================================================
rank                ``o_rank`` never falls within a phase and equals the
                    model's rank at the end
test results        in test order, one for each accepted test, with the
                    model's result for the rows accepted in earlier cycles
query               response exactly one cycle after each request, pivot and
                    determined bits and variable as in the model, source
                    check of each source below the rank, zero fields as
                    section 10 of the unit specification gives them
transform           the XOR of the accepted rows named by the transform
                    equals the model's pivot row of the column
idle                low in the cycle after a row or test is accepted, high
                    before each ``i_start``
reset               ready outputs low in every reset cycle, test and query
                    valids low from the second
==================  ==========================================================

The cases are listed below.

=========================  ===================================================
Case                       Content
=========================  ===================================================
full_rank_*                128 columns, rank 128 from 150 and from 400 dense
                           rows, and a staircase whose every insertion
                           substitutes back into earlier pivot rows
deficient_*                rows from a random subspace, rank below the column
                           count, tests offered after, with and midway
                           through the rows
duplicates_and_zeros       repeated and all-zero rows among sparse ones
sparse_*                   rows of one to six bits, like leftover checks
columns_*                  0, 1, 2, 7, 64, 100 and 127 registered columns
back_to_back_*             128-column phases followed by small ones with
                           ``i_start`` and no reset
contention_*               rows and tests offered together every cycle
reset_mid_*, after_reset*  reset during the rows, a phase without
                           ``i_start`` that registers a column in the first
                           cycle after reset, then one with it
rate_rows                  200 rows and 200 tests offered every cycle
=========================  ===================================================

The results of the committed RTL are given below.

=======================================  =====================================
Run                                      Result
=======================================  =====================================
``make test-dense``                      46 cases passed in simulation, 50
                                         systems and 3,160 test vectors
                                         agree with galois
``make test-dense``, rate_rows           1.99 cycles a row over 200 rows (two
                                         in steady state), 1.00 cycle a test
``dv/mutants/run.sh 31 32 33 35``        31, 32 and 35 killed by
                                         ``test-dense``, 33 line gone (34 is
                                         waived and not run)
``make synth-pen_dense``                 12.5 ns met at the slow corner by
                                         the layout estimate, 37,371 flops,
                                         4.30 mm²
``make synth-speed-pen_dense``           4.85 ns, limited by the determined
                                         bit of the query port
=======================================  =====================================

``pen_dense`` is instantiated in ``pen_top`` and runs in the structure-phase
testbench of section 10. No formal proof covers it.

10 Structure-phase unit testbench
=================================

``make test-peel`` builds ``pen_peel`` with ``pen_inact`` and ``pen_dense``
and drives them from a C++ harness (``dv/units/peel``) with models of the
erasure bitmap read port and of the column and row lookup ports of
``pen_codemem``. The expected results come from the reference model
(``binary_structure`` and its peeling in ``dv/model/pen_model_struct.cpp``),
which is built into the harness. Every run starts from random flop and RAM
state with assertions on. Ports see random backpressure, latency and gaps.

The harness checks the rules below after every phase that ends without an
injected error or abort.

==================  ==========================================================
Check               Rule
==================  ==========================================================
summary             erased, resolved, ``rec_len``, ``rec_first``,
                    inactivations, rank, ``cap_erasures``, ``cap_inact`` and
                    ``stalled`` equal the model's
variable state      erased, resolved, inactive and ordinal of every variable
                    equal the model's, read back through the data-phase port.
                    ``zero_vec`` is set for entries before ``rec_first``,
                    clear after it, and set for an inactive variable exactly
                    when its column is free
record              every entry's check holds its variable, every other
                    erased variable of the check is inactive or resolved at
                    an earlier entry, and the variable state points back
lookups             the build reads the erased variables' columns in index
                    order, and the column lookup count matches the model's
                    resolutions and inactivations
columns             columns are registered in order, to the model's inactive
                    variables, and each UNIT names its column
vectors             every TERM and TEST reads an ordinal written by a UNIT
                    or STORE of the same phase
pen_dense           rank, test results and query responses equal a shadow
                    elimination of the rows and tests seen at its ports
drain               no request, lookup, command or test is left after done
==================  ==========================================================

The cases are listed below.

=========================  ===================================================
Case                       Content
=========================  ===================================================
ira_*, ldpc_*              120 random codes of 32 to 600 segments, DECODE at
                           erasure probabilities 0.02 to 0.6 and ENCODE,
                           back to back
ira_*_p*, ldpc_*_p*        seven binary codes of ``dv/tests/cases`` (32 to 384
                           segments) at 0.2 to 0.7
rank_deficient_*           every parity and a fifth of the sources erased,
                           rank below the inactivations
forced_inact_*             checks that each hold all hard variables but one,
                           giving exactly 38, 128 and 129 needed
                           inactivations
cap_*                      more than 4,096 erased segments
coef_ram_flip*             one and two flipped bits in every coefficient word
                           at the first TERM
stale_vectors_*            phases back to back with fewer erasures after
                           many inactivations
reset_mid_*                reset during intake and peeling, and during the
                           elimination steps, then a checked phase
abort_*, abort_elim_*      ``i_abort`` at random points and in the
                           elimination steps, then a checked phase
rs_*                       RS profiles, intake only
team_code_*                the team's (2,048, 1,024) IRA code at 0.40 and 0.44
=========================  ===================================================

The results of the committed RTL are given below.

=======================================  =====================================
Run                                      Result
=======================================  =====================================
``make test-peel``                       228 cases passed
``make test-peel``, team_code_*          structure phase 10,632 cycles at
                                         0.40 and 11,666 at 0.44, 15,030 for
                                         a 0.44 pattern with 4 inactivations
``dv/mutants/run.sh 38 39 40 41``        all four killed by ``test-peel``
=======================================  =====================================
