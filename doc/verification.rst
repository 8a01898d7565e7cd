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
                                      erasure patterns, segment errors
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
bitmap read. A hold range keeps back the responses to writes that overlap it,
while other writes complete, until the test clears it. During reset the testbench can drive an APB write and every AXI
valid and ready input high, to show that no transfer is taken.

1.2 Segment errors
------------------

A test of CHECK decoding makes received segments wrong in memory before it
posts the job. An error is a byte pattern XORed into the payload at an
offset. In a block with trailers the trailer is either rewritten to the CRC
of the wrong payload, so the CRC passes and only the residual checks can find
the error, or left as it was, so the segment fails its CRC. The harness keeps
the codeword it built, hands the errors to the model with the descriptor
(``Faults::segment_errors``), and the model decodes memory as it stands.

1.3 Processor model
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
                            trailer beats included. Where the model writes a
                            value decoded from an injected error, the value
                            must be the model's, and the case must lie within
                            the limits of interface specification section
                            10.5 (below)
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
                            and no write beat is offered before the cycle
                            after its address handshake (assertion
                            ``p_w_after_aw`` of ``pen_axi_wr_sva``)
AXI handshakes              valid and payload hold until ready, RREADY and
                            BREADY high out of reset
APB                         every access completes with zero wait states,
                            except an access held over a reset
reset                       from the first reset cycle on, no valid, ready,
                            PREADY or interrupt is high
trailer reads               before the job has read a trailer that fails its
                            CRC, no trailer beat of a segment and no beat of
                            an RS segment is read twice, except in a CHECK
                            job that the model gives more than one attempt.
                            At the record no such beat has been read more
                            often than the record's ``attempts``
bitmap writes               every unrecovered bitmap beat holds its final value
                            and is written once in a job
==========================  ==================================================

A new attempt can only follow a CRC failure, so until the job has read a
trailer that fails its CRC (against the payload in memory) it is in its first
attempt, and a second read of a tracked beat fails the test. After the first
failing trailer, each read is no longer judged on its own, because the
boundaries between attempts are not visible at the ports. Only the total
reads of each beat are then compared with the record's ``attempts``. The
block reads are those of the oldest coding job that has not yet issued a
bitmap write, because coding jobs run one at a time and the bitmap follows
the data phase. In CHECK decoding a located segment also starts an attempt,
without any port showing it, so the strict rule is kept only for CHECK jobs
that the model runs in one attempt.

A written value that differs from the codeword is accepted only where the
model predicts it and the specification permits it. When a CHECK prediction
holds such a value, the harness finds the erased set of the committing
attempt, asks the model for the residual matrix H' of that set, and accepts
the value only when an injected error lies in a received segment whose column
of H' is zero, or when two injected errors share a stripe. Any other wrong
value in a prediction fails the test as a fault of the model.

Where two errors with different values share a stripe, the failing checks,
and so the location, depend on the pivots the engine chooses, and the model
marks its prediction as not exact. Such a job is held to the model's bounds
only: its outcome is one of the model's possible outcomes, it writes only
segments that some location lets it write, with their codeword values unless
the model allows a wrong value, a failed job counts nothing as written, it
runs at most the retry limit plus one attempts and locates fewer segments
than it runs attempts, every erased source it does not write is listed, no
bitmap bit is set at k or above, and ``unrecovered`` equals the bits set.

3 Tests
=======

Each test is a named function of the harness, run as
``simv +test=NAME +seed=N``. The tests and what each checks beyond section 2
are listed in the table below.

==============================  =======================================================
Test                            Checks
==============================  =======================================================
reg_reset                       ID in the first cycle after reset, reset value of
                                every register, ``sw/pen_regs.h`` offsets, fields and
                                reset values against the interface specification
reg_reset_held_access           writes to a RW, a ring size and a read-only register
                                and a read, each with its setup phase before a reset
                                and its access phase held through it, complete with
                                PSLVERR and change nothing
reg_access                      byte strobes, read-only registers, every word from
                                0x000 to 0xFFC outside the register table unmapped and
                                the table's registers unchanged by writes there, ring
                                size limits, ring writes refused while enabled, index
                                reset on ring writes, W1C and WC registers, STAT_RESUME,
                                STAT_KEPT and STAT_OUT_* of BAD_STATE zero after reset
enable_idle                     STATUS.IDLE and BUSY through enable and disable
irq_clear                       IRQ_STATUS.DONE set by a record with the IRQ flag,
                                kept by writes that hold no one for it, masked and
                                unmasked by its enable, cleared by writing one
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
profile_sum_carry               an image whose two edge orders differ only in the
                                upper half of S1, by the carry out of its lower half,
                                with S2 equal: PROFILE_INVALID by the model and by
                                sums the test computes itself, the reloaded slot
                                invalid, a DECODE on it PROFILE_INVALID
profile_sum_second              the same with S1 equal and S2 differing only in its
                                upper half, by the carry out of its lower half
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
ring_base_carry                 both rings just below a 4 GiB boundary, so that the
                                ring offset carries into the upper base bits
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
                                reset and (``_warm``) 17,000 cycles after it, when the
                                sweep of the stripe-state RAM has passed every word
flip1_*, flip2_*                single and double flip of one chosen word of each RAM
                                (section 7.1): single corrected with the job as
                                predicted, STAT_ECC_CE and its interrupt, double
                                ECC_ERROR with STAT_ECC_UE, slot invalid only for
                                profile RAMs
status_phases                   JOB_STATUS polled continuously, alternating with
                                CQ_HEAD, through a DECODE, an ENCODE, a CRC retry
                                that commits, a CRC_ERROR with its marking phase, a
                                load, a bad descriptor and an invalid slot (never
                                shown), SCRATCH_TOO_SMALL, an RS DECODE and a CHECK
                                DECODE that locates a segment: zero with VALID
                                clear, only running coding jobs shown, phases
                                allowed for the job, rising within an attempt, one
                                attempt at a time through STRUCTURE, attempts as
                                the model predicts, RECORD last with the record's
                                attempts, VALID set before and clear after CQ_HEAD
                                passes the record, and every erasure bitmap, segment,
                                scratch and bitmap request between two polls in a
                                phase that the interface specification allows
status_abort_reset              an ABORT of a job shown in DATA: BITMAP then RECORD
                                in the same attempt, no BITMAP_CHECK or COMMIT. A
                                reset with the next job in DATA: zero in the first
                                cycle after reset, and the next job shown as
                                sequence number 1 from attempt 0
stats_sequence                  every statistics counter against the testbench tally
                                after loads, DECODEs with and without RESTORE_PARITY,
                                a PARTIAL, an ENCODE, a CRC retry and a CRC_ERROR, a
                                read and a bitmap write error, a corrected profile
                                word, an uncorrectable variable state word and a
                                queued ABORT, only those two SEC-DED sources counting,
                                clear by any write whatever its strobes, counting
                                from zero after
random_mix                      a stream of 36 steps (28 with inactivation and RS jobs)
                                over four slots: loads and reloads, DECODE with and
                                without RESTORE_PARITY, ENCODE, queued ABORTs, bad
                                descriptors, short scratch, 0 to 5/4 of the parity
                                count erased, T from 16 to 2,048 with random strides in
                                blocks of at most 64 KiB, and 4,096 on 5 % of the
                                blocks of codes of up to 64 segments, trailers with CRC
                                corruption and retry limits, SLVERR or DECERR on reads
                                and on bitmap writes, single flips in the reorder
                                buffer, double flips in the symbol buffer, jitter and
                                backpressure, and one reset at a random point with
                                transfers outstanding (with an APB write and all AXI
                                inputs driven during it on half the seeds), an access
                                in the first cycle after it, fresh rings and profiles
                                and the rest of the stream. The counters are checked
                                against the records since the reset, and the test fails
                                unless the stream drew a read error response, a single
                                and a double flip and an ABORT. It runs on eight seeds
                                (section 7)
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
rs_abort_inversion              ABORT 1,200, 1,800 and 6,000 cycles after the
                                erasure bitmap read of 32 erasures, in the column
                                load, the elimination and the matrix build of the
                                inversion: ABORTED with no segment read, the block
                                unchanged and every source bit of the bitmap set,
                                then a fresh RS job
rs_abort_data_chain             RS (40, 8) with sources 1 and 5 and five parity
                                segments erased, RESTORE_PARITY, T = 128 to 512,
                                ABORT 0 to 200 cycles after JOB_STATUS shows DATA
                                in five jobs, three of them with block reads
                                slowed by 400 or 1,000 cycles: ABORTED with the
                                model's bitmap, every written segment at its
                                codeword value, then a fresh RS job
rs_table_ue_invalidates         two bits flipped in every table word of an RS
                                (40, 8) slot, then in every word of a binary
                                (48, 24) slot: the DECODE on the slot ends
                                ECC_ERROR with every source listed, STAT_UE of
                                CODEMEM and ECC_UNCORRECTED set, PROFILE_VALID
                                loses the slot once the record is visible, the
                                next DECODE on it ends PROFILE_INVALID. The
                                binary slot stays valid while the RS slot is lost.
                                Reloads of both slots then decode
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
stop_bitmap_slverr              DECODE with TRAILERS and RESTORE_PARITY, T = 256, one
                                erased source and three erased parity segments, and
                                a received source whose payload fails its CRC, read
                                early in the data phase. The block reads issued once
                                its trailer is back get SLVERR: BUS_ERROR, CRC
                                failures 1, and the bitmap and ``unrecovered`` list
                                the erased and the failed source. ``+rs=1`` runs RS
                                (64, 56), ``+check=1`` adds CHECK, and ``+retry=1``
                                gives retry limit 1 with a second source corrupted
                                after attempt 0 has read it, so that the stop follows
                                its failure in attempt 1 and both are listed
stop_bitmap_abort               as ``stop_bitmap_slverr``, with the later block reads
                                slowed by 3,000 cycles and an ABORT fetched in DATA:
                                ABORTED
stop_bitmap_scrub               as ``stop_bitmap_abort``, with two flipped bits in a
                                column RAM word of the slot, which the scrubber finds
                                in DATA: ECC_ERROR
stop_bitmap_resume              RESUME with TRAILERS and retry limit 0 whose lowest
                                open source arrives with a bad payload, stopped by
                                SLVERR or, with ``+abort=1``, by an ABORT once its
                                trailer is back: the bitmap lists the sources of X
                                and the failed arrival. ELIM image of the (32, 16)
                                IRA code, or with ``+rs=1`` an ERASURES image of RS
                                (64, 56) that lost n − k + 3 segments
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
                                first trailer job after each reset to the time of
                                the others. The 15-bit epoch of the full-size build
                                does not wrap in 278 jobs, so the wrap itself is
                                tested by ``test-xeng`` at 64 segments (section 11)
xeng_trailer_once               peeling DECODE with trailers of a (128, 64) IRA code
                                whose received segments are read by many checks:
                                every trailer beat read once, and the last stripe
                                of every read segment read with its trailer
xeng_claim_flip_once            peeling DECODE with trailers of a (128, 64) IRA code,
                                one bit of the stripe-state word of the segment
                                whose stripe 0 a pilot run read most often flipped
                                at its first stripe 0 read, with two or more reads
                                of that stripe after it: counted once in
                                STAT_CE_XENG and STAT_ECC_CE, the block recovered
xeng_trailer_retry              one corrupted trailer and retry limit 2: two
                                attempts, no trailer beat read more than twice
xeng_first_after_reset          the first trailer DECODE after reset takes no more
                                than the same DECODE run 20,000 cycles later, with
                                a slack of four read jitters and 200 cycles
xeng_short_last_stripe          RS (3, 2) with T = 272 and segment 0 erased: the
                                stripes are read in RS order with one-beat last
                                stripes, so segment 2's last stripe continues a CRC
                                left two jobs before. The same with a failing
                                trailer on segment 2 (CRC_ERROR), with parity
                                restored at T = 528, an ENCODE, and a binary code
                                at T = 272 and 528
sched_parity_only               parity-only DECODEs of binary codes, with and
                                without trailers, with no scratch slot and with
                                enough for a data phase, one pattern needing
                                inactivation: no read of the block or the scratch
                                area, block unchanged, record with the structure
                                phase's inactivations and rank, and RESTORE_PARITY
                                restoring the erased parity
sched_parity_only_rs            the same for an RS profile, which also skips the
                                inversion
sched_bitmap_check              a two-beat bitmap whose second beat holds a source
                                whose variable state word is made uncorrectable
                                after the data phase: the check pass fails the job
                                with ECC_ERROR before the first beat is written, each
                                beat is written once with the bits of the failed
                                job, STAT_ECC_UE counts the word
sched_rs_error_then_binary      an uncorrectable recovery matrix word fails an RS
                                data phase, and the binary jobs after it and an RS
                                job without a data phase complete without that error
halt_in_phase                   ring error (a record write error of a reload running
                                beside it) while a binary DECODE with trailers is in
                                its structure phase and in its data phase: the job
                                is discarded without a record, RING_ERROR and its
                                interrupt set, CQ_HEAD held, a fresh job completes
                                after recovery with consecutive sequence numbers
halt_in_phase_rs                the same in the inversion and the data phase of an
                                RS (255, 223) DECODE with 32 erasures
halt_structure_end              ring error (the record of an ABORT of a sequence
                                number never fetched, posted ahead, fails once its
                                held response is let go) while a binary DECODE
                                waits for its erasure bitmap, slowed by 400
                                cycles: no record, RING_ERROR and its interrupt
                                set, CQ_HEAD held, nothing outstanding, and a
                                fresh job completes after recovery with the next
                                sequence number
halt_scratch_check              the same, released a chosen number of cycles after
                                the doorbell, each trial from reset (section 7):
                                JOB_STATUS read at every cycle finds the SCRATCH
                                cycle, STATUS read at every cycle finds the delay
                                from the release to RING_ERROR, and a halt placed
                                in that cycle leaves the job without any request
                                of its data phase, RECORD shown until the discard
                                and nothing written. Halts one cycle earlier and
                                later finish the structure phase and the whole
                                data phase. Recovery and a fresh job follow
halt_mark                       the same while the structure phase that marks a
                                segment failing its CRC at retry limit 0 waits for
                                its erasure bitmap (the second read of it, slowed by
                                400 cycles): no third read, block unchanged
commit_bus_error                SLVERR on the commit write of one written segment,
                                in a DECODE with TRAILERS and in one with CHECK:
                                BUS_ERROR with the model's bitmap, that segment
                                not written, STAT_OUT_BUS_ERROR 2, and a fresh job
                                completes
commit_ecc_error                double flips of record entries 20 to 39 of a
                                40-entry record, kept from the first scratch read
                                of the commit to the record: ECC_ERROR with every
                                erased source listed, STAT_UE_PEEL and the
                                ECC_UNCORRECTED interrupt, and a next job completes
read_error_image_bitmap         SLVERR on a profile image read and on an erasure
                                bitmap read: the load ends BUS_ERROR with its slot
                                invalid, the DECODE BUS_ERROR with every bitmap bit
                                set, and the next jobs run
stop_crc_bitmap_bus_error,      DECODE of a (60, 30) IRA code, T = 256, with
stop_crc_bitmap_abort,          TRAILERS and RESTORE_PARITY at retry limit 0, source
stop_crc_bitmap_ecc             a and three parities erased and received source b,
                                read first, failing its CRC. Once b's trailer has
                                returned the job is stopped by SLVERR on the next
                                block read, by an ABORT met in DATA, or by a double
                                flip in the reorder buffer: bits a and b listed,
                                unrecovered 2, CRC failures 1, block unchanged, one
                                erasure bitmap read, and JOB_STATUS from DATA to
                                BITMAP and RECORD only
stop_crc_bitmap_rs              the SLVERR case on RS (40, 8) with T = 256
irq_low_in_reset                resets of one and five cycles with ``o_irq`` high
                                from a record with the IRQ flag: the reset check
                                runs in every reset cycle and ``o_irq`` is low in
                                each
check_flag_load_abort           ABORT with CHECK of a queued and of a completed job,
                                and LOAD_PROFILE with CHECK: the records of the same
                                jobs without the flag, and a DECODE on the loaded
                                slot as the model predicts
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

3.3 CHECK decoding tests
------------------------

Every CHECK test posts DECODEs with the CHECK flag, checks before the run
that the model predicts the outcome, located count and last located segment
it sets out to exercise (a test that cannot set up its case fails), and after
the records checks the recovered set and bitmap against the model. The
segments to make wrong are chosen from the model's residual matrix H' of the
erased set: a segment that one error would locate has a column that is not
zero and that no other received segment shares. The tests are listed in the
table below.

==========================  =====================================================
Test                        Case
==========================  =====================================================
check_one_peel,             one wrong source without trailers, one wrong parity
check_one_inact,            with its trailer made valid, the same parity with
check_one_deficient         RESTORE_PARITY, located and decoded again, on peeled
                            patterns of a (128, 64) IRA code, full-rank
                            inactivation patterns of a (200, 100) code, and
                            rank-deficient patterns in which only residual
                            checks holding erased variables see the segment
check_deficient_open        a rank-deficient pattern of the (200, 100) code in
                            which every residual check that sees the wrong
                            segment also holds an erased segment that is not
                            determined, so a rule testing only fully
                            determined checks would see nothing. With and
                            without trailers: located and PARTIAL
check_ee1                   ``ee1_32_16`` with sources 0 to 2 erased: rank 0,
                            a wrong source 3 seen only by the leftover row that
                            reduces to zero, ERRORS_DETECTED at retry limits 0
                            and 2. A wrong source 5 is located (PARTIAL)
check_ee2                   ``ee2_32_16`` with sources 0 to 2 erased and source
                            0 inactive: wrong parity 19, 20 or 16, each sharing
                            its column of H', ERRORS_DETECTED. A wrong source 5
                            is located (COMPLETE)
check_one_stripe            an error confined to stripe 2 of four
check_one_byte              a one-byte error, with and without trailers
check_short_last_stripe     T = 272, the error in the one-beat last stripe
check_two_same              identical error bytes at the same offsets of two
                            segments, whose failing checks do not depend on the
                            pivots, three blocks
check_two_limit0            two wrong segments at retry limit 0:
                            ERRORS_DETECTED without location
check_two_mixed             two wrong segments with different values in one
                            stripe, retry limits 1 to 4, peeled and inactivated
                            patterns, held to the model's bounds where it gives
                            them
check_two_stripes           wrong segments in stripes 0 and 2, located one at a
                            time in three attempts
check_ee4                   trailers, T = 512: segment 9 fails its CRC and 7
                            is wrong with a valid trailer, both in stripe 0.
                            Retry limit 2: COMPLETE with 9 erased and 7 located.
                            Retry limit 0: CRC_ERROR, and every trailer of a
                            segment the attempt reads has been read
check_located_limit0        a located error at retry limit 0: ERRORS_DETECTED
                            in one attempt
check_early_end_reads       no trailers, T = 4,096, retry limit 0, the error in
                            stripe 0, 5 or 14: ERRORS_DETECTED, and no stripe
                            after the next one is read (section 7)
check_no_erasures           no erasures: every segment is read and every check
                            is residual, then a wrong source and a wrong parity
                            are located
check_parity_only           parity-only loss without RESTORE_PARITY and a wrong
                            source, which is located and written
check_nothing_determined    a pattern that determines no erased segment but
                            leaves residual checks, with a located error
check_unseen                every parity erased with RESTORE_PARITY (no
                            residual check) and a wrong source, then a pattern
                            with residual checks in which the wrong segment's
                            column of H' is zero: COMPLETE with the parities or
                            sources decoded from it written wrong, as the model
                            predicts
check_cap_inact,            the 129th inactivation and more than 4,096 erasures
check_cap_erasures          with a wrong segment that the kept result's
                            residual checks locate
check_bad_descriptor        ENCODE with CHECK: BAD_DESCRIPTOR and no read of
                            the block. A DECODE with CHECK on an RS slot runs
                            and completes as the model predicts
check_abort_check_pass      ABORT with 16 reads in flight in a CHECK job without
                            erasures, whose data phase is all residual sums
check_abort_location,       ABORT or reset once JOB_STATUS shows the location
check_reset_location        phase of a located error on the team code with
                            64-byte segments (section 7): the target ends
                            ABORTED without reading its block again, or after
                            the reset, with JOB_STATUS zero, a fresh CHECK job
                            locates
check_halt_location,        ring error (a record write error of a reload posted
check_halt_commit           ahead, whose write response is held) once JOB_STATUS
                            shows the location phase of a located error on the
                            team code with 64-byte segments, or once the commit
                            of such a CHECK job without errors has begun: the
                            job is discarded without a record and starts no
                            second attempt, a job halted in location leaves its
                            block unchanged, and a fresh CHECK job locates after
                            recovery
check_flip1_label,          single and double flip of the located segment's
check_flip2_label           word of the check label RAM from the start of
                            location: result unchanged with STAT_CE_PEEL, or
                            ECC_ERROR with STAT_UE_PEEL and the block unchanged
check_slverr_residual       SLVERR on stripe 1 of a segment that only checks
                            without erasures hold: BUS_ERROR, block unchanged
check_stats                 a located error, ERRORS_DETECTED at limit 0, two
                            located errors, a clean CHECK job and a DECODE
                            without CHECK: STAT_LOCATED,
                            STAT_OUT_ERRORS_DETECTED, STAT_RETRIES,
                            STAT_FAILED and STAT_JOBS, and a clear of each
random_mix (``+check=1``)   half the binary DECODEs with CHECK, 60 % of those
                            with a wrong segment of 1 to 16 bytes, 15 % of the
                            wrong segments failing their CRC, on seeds 9 and 10
                            (10 with inactivation patterns)
==========================  =====================================================

The codes ``ee1_32_16`` and ``ee2_32_16`` are written by
``dv/gen/gen_codes.py``. Each holds the checks of its review case with a
parity each, and the other checks hold only sources that the case does not
erase.

3.4 RS CHECK decoding tests
---------------------------

The RS CHECK tests run on RS tables in root and systematic form.
``rscheck_one``, ``rscheck_detect``, ``rscheck_ee3``,
``rscheck_no_erasures`` and the location tests at the end of the table
below use the (255, 223) tables, and the others the (40, 8) tables, which
have the same 32 checks, so every residual count is the same at a sixth of
the data phase and location. Each test states the outcome,
located count, last located segment, attempts and residual count that the
rules of the interface specification (section 10.5) give for an MDS table,
and checks before the run that the model predicts the same. With e erased
segments the residual count is s = n − k − e, a single wrong received
segment is located when s is 3 or more, detected when s is 1 or 2, and not
seen when s is 0. After the records each test checks the recovered set and
bitmap against the model, checks that a job ending CRC_ERROR,
ERRORS_DETECTED or SCRATCH_TOO_SMALL left its block unchanged, and checks
the reads of the first attempt: no erased segment is read, every received
segment is read from its first beat while residual checks exist, and read
whole when the job carries trailers or commits, unless a later attempt
erased it. For every located job that commits, the received bytes of the
first attempt, wrong segment included, are dumped with the model's
codeword, and reedsolo decodes them from the first attempt's erasures alone
(``dv/check/check_reedsolo.py``, one ``reedsolo`` line of the run). The
tests are listed in the table below.

==========================  =====================================================
Test                        Case
==========================  =====================================================
rscheck_one                 s = 3 and s = 32 in both table forms, one wrong
                            source or parity in stripe 0 or 1, with and without
                            trailers and RESTORE_PARITY: COMPLETE, the segment
                            located in attempt 0 and decoded in attempt 1,
                            seeds 1 and 2
rscheck_detect              one wrong source with s = 2 (retry limit 3) and
                            s = 1 (trailers), and s = 2 on the (40, 8) table:
                            ERRORS_DETECTED in one attempt, nothing written.
                            s = 0 with RESTORE_PARITY: COMPLETE with the
                            segments decoded from the wrong one written as the
                            model decodes them
rscheck_ee3                 s = 2 with two wrong segments at one byte whose
                            syndrome is a multiple of the column of exactly one
                            third segment, both table forms, retry limits 1 to
                            3: ERRORS_DETECTED, nothing located or written
rscheck_two_same_byte       two wrong segments whose errors start at the same
                            byte, s = 3, 8 and 32, retry limit 3:
                            ERRORS_DETECTED, nothing located
rscheck_two_bytes           two wrong segments whose first wrong bytes differ:
                            s = 32 and s = 4 at retry limit 2 locate both and
                            complete in three attempts. s = 32 at retry limit 1
                            and s = 3 end ERRORS_DETECTED with one located
rscheck_later_stripe        T = 1,024, the error in stripe 3 only, with and
                            without trailers: located and COMPLETE
rscheck_parity              six erased sources and one erased parity, a wrong
                            parity located without and with RESTORE_PARITY,
                            written only with it, in both table forms
rscheck_no_erasures         no erasures: residual 32 and every segment read,
                            then a wrong source (written) and a wrong parity
                            (not written) located
rscheck_parity_only         five parities lost without RESTORE_PARITY (EE5):
                            clean, then a wrong source located and written.
                            30 parities lost and a wrong source:
                            ERRORS_DETECTED. Every parity lost, or 33 erasures:
                            residual 0 and no read of the block
rscheck_ee4                 trailers, T = 512, ten erasures: one segment
                            fails its CRC and a source is wrong under a valid
                            trailer, both in stripe 0. Retry limit 2: COMPLETE
                            with the first erased and the second located in
                            three attempts. Retry limit 1: ERRORS_DETECTED
                            without location. Retry limit 0: CRC_ERROR
rscheck_scratch_small       six erasures with five slots, six slots with a
                            located error (the next attempt needs seven), and a
                            parity-only loss of four with three slots:
                            SCRATCH_TOO_SMALL with no read of the block, while
                            the same loss without CHECK needs no slot and with
                            four slots completes. No erasures needs no slot
rscheck_stats               one located, two located, ERRORS_DETECTED with
                            s = 2, a clean CHECK job and a DECODE without
                            CHECK: the records' located, last located and
                            residual fields, STAT_LOCATED,
                            STAT_OUT_ERRORS_DETECTED, STAT_RETRIES,
                            STAT_FAILED and STAT_JOBS, and a clear of
                            STAT_LOCATED
rscheck_abort_location,     ABORT or reset once JOB_STATUS shows location
rscheck_reset_location      (below): the target ends ABORTED with its block
                            unchanged and no second attempt, JOB_STATUS going
                            from location to the bitmap or the record, or
                            after the reset, with an access in the first cycle
                            and JOB_STATUS zero, a fresh CHECK job locates
rscheck_flip1_matrix,       single or double flip, kept from the start of
rscheck_flip2_matrix        location to the next attempt's bitmap read, of the
                            last word of the highest received column of the
                            recovery-matrix RAM, which holds residual
                            coefficients only: COMPLETE as predicted with
                            STAT_CE_GFINV, or ECC_ERROR with STAT_UE_GFINV, no
                            second attempt and the block unchanged
rscheck_parity_no_scratch   every parity lost without RESTORE_PARITY, with and
                            without trailers, and no scratch slot, on the
                            (15, 11) table in both forms: COMPLETE with
                            residual 0, one attempt, nothing written and no
                            read of the block. Two parities lost and no slot:
                            SCRATCH_TOO_SMALL with no read of the block
random_mix_rscheck          the stream of random_mix with ``+check=1 +rs=1``,
                            seeds 11 and 12 (12 with inactivation patterns).
                            Slot 3 holds a systematic RS table and slot 2 a
                            root-form one, (40, 8) or (15, 11), and CHECK is
                            drawn on both. At least one RS CHECK decode of
                            each stream has a wrong segment, and the records
                            of each stream locate at least one RS segment on
                            each table form. In its second half the stream
                            draws, for a form that has located nothing, a
                            CHECK decode with at most n − k − 3 erasures, a
                            retry limit of 1 to 3, a wrong segment under a
                            valid trailer and no other fault. The report line
                            gives the located segments of each form
==========================  =====================================================

The stop and flip tests of RS location decode a block without trailers,
T = 1,024, with four erasures, a wrong source in stripe 0 and retry limit 2.
Its first attempt ends after stripe 0, and location reads seven words of
each of 251 columns, about 1,757 cycles at the rate of the unit
specification (section 11.2). Each test polls JOB_STATUS until it shows
location of attempt 0 for the job, then posts the ABORT, resets after a
further 0 to 600 cycles once a last read still shows location, or starts the
flip. Every response of a phase arrives before JOB_STATUS leaves it, so the
stopped job must make no block read after location was shown, and it must
never read its erasure bitmap a second time. A job stopped in location may
or may not have marked its segment, so its bitmap must list exactly its
erased sources, the located source being free.

3.5 Type-II hybrid ARQ tests
----------------------------

The tests of KEEP and RESUME run chains on one block, one job at a time, so
that each RESUME is predicted from the image in memory. Before each RESUME
the block, state-in and the generation word are read, and after its record
the harness checks the segments written against the model and the codeword
(``check_resume_writes``), state-in and, for a failed job, the generation
word unchanged, and the documented part of the image and its generation word
(``check_state``). After the last job of a chain the segments with a valid
value must be those a decode of everything received determines, and the
last bitmap must list the rest (``check_chain``). The write monitor
(``HarqMonitor``) watches the order of the clear, the bitmap, the image
steps and the work slots of every job, and each test compares STAT_RESUME,
STAT_KEPT and the BAD_STATE outcome counter with its records
(``check_harq_counters``). Apart from harq_erasures_chain, the binary tests use
codes of 60 to 96 segments and segments of 32 to 256 bytes. The tests are listed in the table below.

=============================  =======================================================
Test                           Checks
=============================  =======================================================
harq_monitor                   the write monitor against the writes a job with KEEP
                               makes, in order and out of it, with the engine idle
harq_resume_complete,          a PARTIAL DECODE with KEEP of an ELIM image and a
harq_resume_complete_trailers  RESUME whose open arrivals complete it, without and
                               with trailers
harq_chain_two_areas           at least three RESUMEs, one open arrival each, on two
                               state areas in turn, a DECODE of another profile's
                               block after each, RESTORE_PARITY and trailers
harq_arrival_classes           arrivals of a free inactive variable, an open source
                               and an open parity segment, of a determined parity
                               segment outside the open set, and of a received and
                               a written segment, which are ignored
harq_resume_nothing            a RESUME without arrivals and one whose arrivals
                               already have a value: nothing written, new pivots 0,
                               an image still kept, then a completing RESUME
harq_last_no_keep              a last RESUME without KEEP and without IRQ:
                               COMPLETE, DONE not set, state-out untouched
harq_erasures_chain            a DECODE of 4,150 erased segments of the (4,400, 200)
                               code with CAP_ERASURES keeps an ERASURES image, and
                               120 arrivals bring the RESUME below 4,096, T = 16
harq_rs_chain                  RS (255, 223) with 40 erased segments and two RESUMEs
                               of four arrivals, PARTIAL then COMPLETE, T = 64,
                               cycles reported
harq_crc_retry                 arrivals u1 and u2 with retry limit 1, u2 determining
                               another segment and u1 failing its trailer, then a
                               CRC_ERROR at limit 0 and the same RESUME posted again
harq_abort_restore,            an ABORT while state-in loads, in the data phase and
harq_abort_data,               while the image is written, then the same RESUME
harq_abort_save                posted again: it completes, or ends BAD_STATE after
                               the image written under the ABORT became live
harq_abort_resume_structure    a RESUME with KEEP of about 60% of the open segments
                               of a (60, 30) chain, run once without KEEP, then
                               aborted 100 to 800 cycles after its descriptor
                               read in eight placements and posted again after
                               each: ABORTED, every source listed after a stop in
                               STATE_LOAD or STRUCTURE and the sources of X after
                               a stop in DATA (section 7), state-in and the word
                               unchanged. The RESUME posted last completes
harq_r2_r3                     R1 (A to B), R2 (B to A) failing SCRATCH_TOO_SMALL
                               and R3 (A to B) behind it ending BAD_STATE, then a
                               RESUME from B
harq_reset_header_word         a reset with the header written and the generation
                               word held back: state-out ends BAD_STATE and state-in
                               resumes, ID in the first cycle after the reset
harq_q_flip                    one bit flipped in both work slots of a kept partial
                               value: that segment is written with the bit flipped
                               and a valid trailer, every other one right
harq_bad_state                 BAD_STATE for a flipped body bit, a wrong magic, a
                               body length above 5,121, each descriptor field that
                               must agree, and another image in the slot. The same
                               image reloaded at other offsets keeps the chain valid.
                               STAT_RESUME, STAT_KEPT and STAT_OUT_* of BAD_STATE are
                               then cleared by a write with one strobe
harq_bad_state_header          BAD_STATE for each remaining check of the header,
                               each failing alone: version, kind, n and k of the
                               header, generation 0 in the header and the word,
                               the same image loaded in slot 1, an ELIM image on
                               an RS slot (header edited to name that slot) and
                               another code of other n and k in the slot. Every
                               RESUME lists all k sources, writes nothing else and
                               leaves state-in and the word. The chain then
                               completes, and STAT_OUT_* of BAD_STATE counts 8
harq_state_in_index_flip       state-in of a (60, 30) chain with bit 5 of byte 1 of
                               body beat 1 flipped (index bit 13 of the first
                               entry), an ordinal bit 11, a vector column 127,
                               bit 15 of the open and erased counts, bit 7 of the
                               inactivations and free columns, and several of
                               these at once: BAD_STATE with all k sources
                               listed, no KEPT, block, scratch area, word,
                               state-in and state-out unchanged, then the image
                               as written completes the chain
harq_slverr_state_read,        SLVERR once on the state-in body read (BUS_ERROR with
harq_slverr_state_write        every bit set) and on the state-out body write
                               (BUS_ERROR, no generation word), then the same RESUME
harq_flip1_restore,            with the arrival bitmap read slowed, flips once
harq_flip2_restore             JOB_STATUS shows the RESUME in STRUCTURE: one bit in
                               the vector of every open variable (corrected, counted
                               under INACT, results as the model), or two bits in the
                               vector of the first open arrival (ECC_ERROR with every
                               source listed, block, scratch, state-in and state-out
                               unchanged), then the same RESUME
harq_reset_structure,          a reset while JOB_STATUS shows the RESUME in
harq_reset_data,               STRUCTURE, DATA, COMMIT, BITMAP_CHECK, BITMAP and
harq_reset_commit,             RECORD, or while its image is written, an access in
harq_reset_bitmap_check,       the first cycle after it, and the chain resumed from
harq_reset_bitmap,             the image that the generation word names, the other
harq_reset_save,               one ending BAD_STATE
harq_reset_record
harq_bad_descriptor            BAD_DESCRIPTOR without a bitmap for CHECK with RESUME
                               and with KEEP, KEEP with ENCODE, misaligned state
                               addresses, 0 slots, fewer slots than the chain holds,
                               and overlaps of state-in, state-out, scratch and the
                               bitmaps. A RESUME without KEEP with any state-out runs
=============================  =======================================================

The phase of a reset is found by reading JOB_STATUS with no gap between the
APB accesses. Interface section 3.4 lists no phase for the state-in load or
the image writes, so the reset during the image is placed by the first write
to state-out seen at the AXI port.

4 Cover points
==============

The cover points are SVA ``cover property`` statements in
``dv/coverage/pen_cover.sv``, which the coverage build binds into ``pen_top``.
The tests do not assert them. ``make coverage`` reports every point by its
label in ``dv/coverage/cover_points.tsv`` with its hit count, and fails when a
listed point is missing or was not hit (``doc/coverage.rst``). The points and
the tests meant to reach them are listed in the table below.

==================================  ==============================  ====================
Cover point                         Labels                          Tests
==================================  ==============================  ====================
APB access in the first cycle       c_apb_after_reset               reg_reset,
after each reset                                                    reset_mid_decode
both ring wraps, phase bit flip     c_sq_wrap, c_cq_phase_flip      ring_wrap,
                                                                    cq_cross_4k
completion ring full and released   c_cq_full, c_cq_released        cq_full
record crossing 4 KiB               c_record_cross_4k               cq_cross_4k
every descriptor rule, every        c_desc_opcode,                  bad_descriptor,
image rule                          c_desc_size,                    profile_invalid
                                    c_desc_stride,
                                    c_desc_align,
                                    c_desc_load_align,
                                    c_image_invalid,
                                    c_pool_conflict
load beside a running job, reload   c_load_beside_job,              multi_profile
in place                            c_reload_in_place
no erasures, no data reads          c_no_erasures                   no_erasures
peeling stops, rank deficient,      c_peeling_stops,                partial,
free inactive variable              c_rank_deficient                inactivation
exactly 128 inactivations, and the  c_inact_128, c_inact_129        ml_inact_128,
129th                                                               ml_inact_129
more than 4,096 erasures            c_cap_erasures                  cap_erasures,
                                                                    ml_cap_erasures
more erasures than parity, rank     c_more_erased_than_parity       ml_deficient
deficient
determined variable depending on a  c_free_with_determined          ml_free_dependent
free inactive one
RS with 0, n − k and n − k + 1      c_rs_no_erasures,               rs_15_11, rs_64_56,
erasures                            c_rs_parity_count,              rs_40_8, rs_255_223
                                    c_rs_beyond_parity
``pen_inact``, ``pen_dense``,       c_top_inact, c_top_dense,       inactivation,
``pen_gfinv`` and ``pen_scrub`` at  c_top_gfinv,                    ml_deficient,
the top level                       c_top_scrub_read                rs_15_11,
                                                                    scrub_single
CRC failure on the last data-phase  c_crc_last_read                 crc_last_read,
read                                                                ml_crc_last_read,
                                                                    rs_crc_last_read
CRC failure followed by a           c_crc_redecode                  crc_last_read,
re-decode                                                           crc_retry_jitter,
                                                                    xeng_trailer_retry
overlapping writes and reads held   c_fence_hold                    commit_fence,
by the fence                                                        crc_retry_jitter
error response on each requester    c_err_desc, c_err_load,         desc_read_error,
                                    c_err_erasure,                  read_error_image_bitmap,
                                    c_err_data_read,                data_read_error,
                                    c_err_record,                   record_write_error,
                                    c_err_data_write                stats_sequence
abort with 16 reads in flight       c_abort_16_reads                abort_running,
                                                                    abort_data_16
no read ID or buffer region lost    c_reads_16_after_abort          abort_data_16,
after an abort                                                      abort_load_body,
                                                                    abort_reload
abort in each job phase, of a       c_abort_structure,              abort_*
running load and reload             c_abort_data,
                                    c_abort_commit,
                                    c_abort_bitmap_read,
                                    c_abort_load,
                                    c_abort_record
reset in each job phase, in the     c_reset_load,                   reset_*,
dense step and in the RS inversion  c_reset_bitmap_read,            ml_reset_dense,
                                    c_reset_structure,              rs_reset_inversion
                                    c_reset_data,
                                    c_reset_commit,
                                    c_reset_record,
                                    c_reset_dense_step,
                                    c_reset_inversion
SEC-DED correction and detection    c_ce_axi to c_ce_gfinv,         ecc_*, flip1_*,
in six units                        c_ue_axi to c_ue_gfinv          flip2_*
uncorrectable state word found in   c_ue_bitmap_phase               flip2_peel_var_late,
the bitmap phase                                                    sched_bitmap_check
scrubber correction and write-back  c_scrub_write_back              scrub_single
scrubber skips unwritten words and  c_scrub_during_load             scrub_unwritten
slots being loaded
slot lost to the scrubber during a  c_scrub_slot_lost               scrub_double
data phase
location with one match, no match   c_loc_one, c_loc_none,          check_one_*, check_ee1,
and more than one match             c_loc_many                      check_ee2,
                                                                    check_two_same,
                                                                    check_two_mixed
CHECK data phase ended early by a   c_check_early_end,              check_one_stripe,
failing residual check, without     c_check_early_end_trailers      check_one_*,
and with trailers                                                   check_ee4
residual check failing at the       c_check_retry_limit             check_located_limit0,
retry limit                                                         check_two_limit0,
                                                                    check_ee1, check_stats
ABORT of a CHECK job in its data    c_abort_check_pass,             check_abort_check_pass,
phase and in location, reset in     c_abort_location,               check_abort_location,
location                            c_reset_location                check_reset_location
RS location with one proportional   c_rs_loc_one,                   rscheck_one,
column, and with none or more than  c_rs_loc_none                   rscheck_two_same_byte,
one                                                                 rscheck_two_bytes
RS residual check failing with s    c_rs_small_residual             rscheck_detect,
of 2 or less                                                        rscheck_stats
RS CHECK data phase with nothing    c_rs_check_no_erasures          rscheck_no_erasures
erased
RS CHECK data phase ended early,    c_rs_check_early_end,           rscheck_later_stripe,
without and with trailers           c_rs_check_early_end_trailers   rscheck_ee4
ABORT of an RS location phase       c_rs_abort_location             rscheck_abort_location
ring-error halt at the end of a     c_halt_structure_end,           halt_structure_end,
binary structure phase, in the      c_halt_scratch,                 halt_scratch_check,
scratch check and at the end of     c_halt_mark                     halt_mark
failed-segment marking
bus error and uncorrectable word    c_commit_bus_error,             commit_bus_error,
at the end of a commit              c_commit_ecc_error              commit_ecc_error
RS CHECK DECODE that lost only      c_rs_check_parity_no_scratch    rscheck_parity_no_scratch
parity, without a scratch slot
RESUME ending BAD_STATE             c_harq_bad_state                harq_bad_state,
                                                                    harq_bad_state_header,
                                                                    harq_r2_r3
ELIM and ERASURES image written     c_harq_save_elim,               harq_resume_complete,
                                    c_harq_save_erasures            harq_erasures_chain,
                                                                    harq_rs_chain
state-in refused by each check of   c_harq_bad_magic,               harq_bad_state,
its header, of its generation       c_harq_bad_version,             harq_bad_state_header,
word and of its CRC                 c_harq_bad_kind,                harq_r2_r3
                                    c_harq_bad_elim_rs,
                                    c_harq_bad_profile,
                                    c_harq_bad_identity,
                                    c_harq_bad_n, c_harq_bad_k,
                                    c_harq_bad_seg_size,
                                    c_harq_bad_stride,
                                    c_harq_bad_block_base,
                                    c_harq_bad_scratch_base,
                                    c_harq_bad_flags,
                                    c_harq_bad_body_beats,
                                    c_harq_bad_gen_word,
                                    c_harq_bad_gen_crc,
                                    c_harq_bad_gen_zero,
                                    c_harq_bad_image_crc
retry in a RESUME                   c_harq_resume_retry             harq_crc_retry
arrival outside the open set, ELIM  c_harq_outside_open_elim,       harq_arrival_classes
and ERASURES image                  c_harq_outside_open_erasures
RESUME that determines nothing      c_harq_resume_nothing           harq_resume_nothing
RESUME that completes the block     c_harq_resume_complete          harq_resume_complete,
                                                                    harq_chain_two_areas
==================================  ==============================  ====================

The CHECK points are sampled on the ports of ``pen_jobq`` (``o_peel_locate``,
``i_peel_done``, ``i_peel_loc`` and ``i_sched_res``). A location phase runs
from ``o_peel_locate`` to ``i_peel_done``, and one stopped by an ABORT, which
ends with no match, does not count as ``c_loc_none``. The RS points use
``o_gfinv_locate``, ``i_gfinv_done``, ``i_gfinv_loc`` and
``i_gfinv_res.residual`` in the same way. An early end is a data phase of a
CHECK job of more than one stripe that ends with ``check_error`` and no CRC
failure, and it reaches the retry limit when ``attempt`` equals the retry
limit. The halt and commit points are sampled on the phase sequencer of
``pen_jobq`` (``u_exec``): its state, ``i_halt``, ``i_peel_done`` and
``i_sched_done`` with the error flags of ``i_sched_res``. The parity-only
point is the end of an RS inversion of a CHECK job with no scratch slot that
goes straight to the bitmap phase.

The points of type-II hybrid ARQ are sampled inside ``pen_state`` and
``pen_peel`` and on the phase sequencer of ``pen_jobq``, as listed below.

=================================  ==========================================
Labels                             Condition
=================================  ==========================================
c_harq_save_elim,                  ``o_done`` of ``u_save`` for a save, not a
c_harq_save_erasures               clear, without a bus or ECC error, by the
                                   kind of the image
c_harq_bad_magic to                the compare register of that check in
c_harq_bad_gen_zero                ``u_load`` (``check_ok_r``) is clear when
                                   the compares are combined, without a stop
c_harq_bad_image_crc               the load ends with the CRC of the image
                                   read different from its CRC field
c_harq_resume_retry                the structure phase of a RESUME ends with
                                   ``attempt`` above 0
c_harq_resume_nothing              the structure phase of a RESUME ends
                                   without an error, halt or stop, with no
                                   new pivot and no newly determined segment
                                   (ELIM image) or no resolved variable
                                   (ERASURES image)
c_harq_outside_open_elim           ``u_resume`` takes an arrival that is not
                                   open and did not fail its CRC
c_harq_outside_open_erasures       the intake walk of a RESUME from an
                                   ERASURES image meets an arrival whose
                                   variable is not in the invalid set
c_harq_resume_complete             the record of a RESUME with outcome
                                   COMPLETE
=================================  ==========================================

An image that was never written fails most checks at once, so the point of
a check counts only on an image whose magic, version and kind pass, and the
points of these three only when the other two pass. Other checks can fail
with it. A wrong scratch base, for example, also reads a generation word
that differs. A failed check in the load after the last attempt of a RESUME
that ended with a CRC failure counts as well, although that job ends with
CRC_ERROR.

The cases below are not cover points, because ``pen_cover.sv`` cannot tell
them apart on the nets between the units. Each named test builds its case
directly and checks its own setup, and ``make coverage`` does not report them.

==========================================  ==================================
Case                                        Tests
==========================================  ==================================
parity-only DECODE, binary and RS, no data  parity_only_decode,
phase                                       sched_parity_only,
                                            sched_parity_only_rs,
                                            review_parity_only
DECODE determining nothing, binary and RS,  undetermined_decode,
trailers                                    review_scratch_undetermined
first trailer job after reset               crc_epoch_wrap,
                                            xeng_first_after_reset
one-beat last stripes in RS order           xeng_short_last_stripe
reset at a random point of a mixed job      random_mix
stream
one chosen word of every RAM, single and    flip1_*, flip2_*
double flip
==========================================  ==================================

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

``make test-top`` runs the decode, encode and RS measurements in full. Its
``accept_recovery`` runs the first two patterns only (one of them
inactivates), which checks that the team code recovers at ε = 0.44 as the
model predicts, and prints a ``SAMPLE`` line rather than the figure. The
recovery figure is measured on all 1,000 patterns by ``make top-cycles``
alone.

5.1 CHECK decoding
------------------

The requirements set no target for DECODE with CHECK, so ``make
top-check-cycles`` measures it and reports the figures as they are. Each
binary case decodes the team code with T = 1,024 and trailers on the same
memory model, and each RS case the (255, 223) code with T = 1,024 and no
trailers, first a DECODE without CHECK of the block and then a DECODE with
CHECK of a copy of it. The runs are listed below.

========================  ====================================================
Run                       Case
========================  ====================================================
check_cycles_decode       ε = 0.40, no wrong segment
check_cycles_located      ε = 0.40, one wrong source in stripe 0 with a valid
                          trailer, located and decoded again
check_cycles_no_erasures  no erasures and no wrong segment, so every check is
                          residual and every segment is read
rscheck_cycles_decode     RS (255, 223) systematic, ten erased segments,
                          T = 1,024 without trailers, no wrong segment
rscheck_cycles_located    the same with one wrong source in stripe 0, located
                          and decoded again
========================  ====================================================

Each run prints a ``MEASURE`` line with the record's cycles, attempts,
located count and residual count, and one with the phases seen at the ports:
the erasure bitmap read to the first segment read (structure phase), the
first segment read to the record (data phases and everything between them),
and the longest gap between two block reads. For a located error that gap
holds the end of the first attempt, the location phase and the structure
phase of the next attempt, which the ports do not separate unless the next
attempt reads the erasure bitmap again. A figure counts only when the job
completes as the model predicts.

The figures below were measured by ``make top-check-cycles`` on the
simulator build of the RTL with CHECK decoding. The DECODE without CHECK of
the same block took 329,920 cycles. The next attempt reads the erasure bitmap
again, so the located run separates location from the second structure
phase.

========================  ============  ========  ========  ==================
Run                       Cycles        Attempts  Residual  Phases at the ports
========================  ============  ========  ========  ==================
check_cycles_decode       419,503       1         216       structure 8,607,
                                                            data 411,206
check_cycles_located      713,272       2         215       structure 8,607,
                                                            end of attempt 0 to
                                                            next bitmap read
                                                            16,458, second
                                                            structure 8,617
check_cycles_no_erasures  438,830       1         1,024     structure 4,310,
                                                            data 434,830
========================  ============  ========  ========  ==================

The residual sums add 89,583 cycles (27 %) to the decode at ε = 0.40. The
located run takes less than two clean CHECK decodes, because its first
attempt ends its sums after stripe 0. With trailers that attempt still reads
every later stripe of each received segment once, so that every trailer is
compared.

The RS runs below were measured by ``make top-check-cycles`` on the
simulator build of the RTL with RS CHECK decoding. The DECODE without CHECK
of the same block, with ten erased segments, took 54,063 cycles.

========================  ============  ========  ========  ==================
Run                       Cycles        Attempts  Residual  Phases at the ports
========================  ============  ========  ========  ==================
rscheck_cycles_decode     139,348       1         22        structure 9,545,
                                                            data 130,113
rscheck_cycles_located    182,241       2         21        structure 9,545,
                                                            end of attempt 0 to
                                                            next bitmap read
                                                            2,117
========================  ============  ========  ========  ==================

A CHECK decode scales every received beat into all 32 slots, so it costs
about what a decode with 32 erasures costs (127,476 cycles in the RS
acceptance run of ``make top-cycles``), whatever the number of erasures. The
located run adds one stripe of the first attempt, the residual tests and the
location phase (the gap of 2,117 cycles, against 1,470 cycles for 245
columns of six words at the rate of the unit specification), and a second
structure phase.

5.2 Pattern shards
------------------

Every erasure pattern of ``accept_recovery`` and of the error-rate test
``cer`` is drawn from a generator of its own, seeded from the test seed and
the pattern index. A run with ``+pattern_first=N +patterns=M`` is a shard
that decodes patterns N to N + M − 1, and these are the same patterns that
a single run from pattern 0 decodes at those indices. ``make top-cycles``
runs the 1,000 recovery patterns as eight shards of 125, and ``make top-cer``
runs 100 patterns a point as eight shards of 12 or 13. ``TOP_JOBS`` sets how
many runs go side by side (8 runs every shard at once).

Each pattern prints a ``PATTERN`` line with its erasure count, a hash of its
erasure bitmap and the fields of its record. A shard prints ``SHARD`` lines
with its totals instead of the ``MEASURE`` line or the table, and leaves the
target to the sum. ``dv/top/sum_shards.py`` sums the shards into one
``ira_recovery`` line and checks it against 990 of 1,000, or into the table.
The sum fails when the listed shards do not cover the patterns once each,
and when a shard is missing, did not pass, prints a line that cannot be
parsed, or states totals that its ``PATTERN`` lines do not give.

Shards and single runs were compared on the Verilator build for both tests
(two shards of 10 against one run of 20 for ``accept_recovery``, two shards
of 2 against one run of 4 for ``cer``). They printed identical ``PATTERN``
lines, and the sums of the shards equal the totals of the single runs.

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
``make top-cycles``                    the acceptance measurements, with
                                       the recovery patterns in shards
``make top-cer``                       the codeword error-rate table, in
                                       shards
``make top-check-cycles``              the CHECK decoding measurements of
                                       section 5.1
``make top-harq-cycles``               the RESUME measurements of section
                                       14.3
=====================================  =======================================

A test listed in ``dv/top/known_failures.list`` is run and reported as a
known failure with its reason, and does not fail the target. The list is
mirrored in ``doc/known_issues.rst``.

7 Decisions of the testbench
============================

Where the specification leaves a choice, the testbench decides as follows.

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
  unrecovered bitmap is expected to list every erased source segment and
  every source segment that failed its CRC, since no segment counts as
  written. When the uncorrectable word stops the structure phase, the
  erasure set counts as unknown and all k bits are expected.
* The model's bitmap of a stopped job takes every CRC failure of the job's
  last attempt as seen, and a read error that the model is told of ends its
  attempt before any trailer of that attempt is compared. A test therefore
  stops a job whose trailer fails only once that trailer has been read, and
  gives the model no read error in an attempt with a failing trailer. The ``stop_crc_bitmap`` tests return
  reads in issue order and slow every block read but those of segment b by
  400 cycles, so that b's trailer has also passed the reorder buffer when
  the stop arrives.
* A reorder buffer word of a burst that returns in order is read out before
  a sticky flip is applied again after its write. ``stop_crc_bitmap_ecc``
  therefore flips beat 0 of the second block read after b's trailer, which
  is not slowed and waits in the reorder buffer behind the first.
* An ABORT of a running job is expected to stop its segment reads within
  200 cycles of the ABORT descriptor's read data, and a descriptor posted
  beside a data phase to be read within four read latencies. The
  specification gives neither bound, and both follow from the round-robin
  grant of read IDs with pipeline slack. The ``stop_crc_bitmap`` tests hold
  a data read error and an uncorrectable reorder buffer word to the same
  200 cycles, counted from the return of the failing burst, or of the burst
  that the flipped one waits behind.
* The gather buffer flip ends with the first write of the job, to a segment
  or to scratch, because the bitmap beat passes through the same buffer. Whether a bitmap beat found
  uncorrectable there is written is not stated (the bitmap is written for
  every dispatched job, and an uncorrectable word is never written), and
  the engine sends it with zero strobes.
* Counter saturation at 0xFFFFFFFF and an event in the same cycle as a
  clearing write cannot be reached or timed from the top-level ports in a
  simulation of practical length. ``make test-regs`` drives ``pen_regs``
  alone and tests both (section 11).
* The harness scrambles each seed (splitmix64) before any of its generators
  starts from it, so consecutive seeds of ``tests.list`` draw unrelated
  stimulus.
* ``random_mix`` runs on eight seeds, each stream with one reset at a random
  point in mid-traffic. Seeds 3 and 5 add ABORTs of the running job
  (``+abort_running=1``). Seeds 6 to 8 add these, erasure patterns that need
  inactivation (``+ml=1``) and RS jobs (``+rs=1``), which take longer, so
  their streams are 28 steps long. ``+reset=0`` leaves out the reset, and
  ``+jobs=N`` sets the stream length (36 steps by default). A fault kind not
  yet drawn is preferred in the second half of the stream.
  ``random_mix_rscheck`` draws its segment sizes without the 64 KiB limit
  on blocks, and 4,096-byte segments for codes of up to 96 segments.

* CHECK tests place a job in its location phase by polling JOB_STATUS until
  it shows LOCATION of attempt 0 for the job. A reset of the team code's job
  comes a further 0 to 4,000 cycles later, once a last read still shows
  location, and an ABORT is posted at once, so that it acts one read latency
  later. Location of the team code takes about 18,000 cycles. The cover
  points ``c_abort_location`` and ``c_reset_location`` also confirm the
  placement in ``make coverage``.
* The halt tests fail the record of an ABORT whose target was never fetched
  and that is posted just ahead of the job under test. Such an ABORT ends
  with NOT_FOUND when it is dispatched and uses no unit, so its record write
  is outstanding, with its response held, while the next job runs.
* The scratch check lasts one cycle, and an APB read takes two, so
  ``halt_scratch_check`` reads each register in two trials one cycle apart.
  It runs every trial from reset with the same descriptors, on memory with a
  40-cycle read latency, no jitter, reads returned in order and every ready
  high, and with APB accesses without gaps, so that the trials repeat cycle
  for cycle up to the release. It checks that the erasure bitmap read, and
  the first data-phase request, fall on the same cycle in every trial. The
  placement of the halt is confirmed by single reads in trials of their own:
  STATUS reads RING_ERROR clear in the cycle before SCRATCH and set in it, and
  JOB_STATUS shows SCRATCH in it. A halt in the scratch check must then end
  the job without a request to its block, its scratch area or its bitmap
  (interface specification, section 8).
* The check label RAM is found by the fragments ``peel`` and ``u_lram`` of
  its wrapper's path (``u_peel.u_locate.u_lram`` in the flip registry). The
  unit specification lists the RAM (section 15) but not its instance name,
  and its word layout is taken to be one word a variable, as section 8.9
  describes.
* Without trailers, the interface specification ends the attempt at the end
  of the first failing stripe, while ``pen_sched`` may first finish the
  stripe it is issuing (unit specification section 12.7), so the model lists
  the reads of later stripes as free (``Prediction::data_reads``).
  ``check_early_end_reads`` allows the next stripe and no later one. The
  program of one stripe of its (128, 64) code is far longer than the 16
  reads and two operations that ``pen_sched`` can run ahead of the engine,
  so the stripe being issued is the failing one or the next.
* An aborted RESUME is placed by JOB_STATUS read every two cycles. A stop
  seen in SCRATCH or DATA must list the sources of X, and a stop in
  STATE_LOAD or STRUCTURE every source. The one-cycle SCRATCH phase can fall
  between two reads, so ``harq_abort_resume_structure`` first runs the same
  RESUME without KEEP and without ABORT. A STATE_LOAD or STRUCTURE that ended
  16 or more cycles short of its length there was cut by the ABORT and must
  list every source. Otherwise either list is accepted, with ``unrecovered``
  equal to the bits of the bitmap.
* The body of an ELIM image is private to the engine. ``harq_state_in_index_flip``
  takes its layout from unit specification section 14.3 (free column beat,
  then an entry beat of four 32-bit entries before the vectors of those
  entries) and takes bits 13:0 of an entry as the segment index and bits
  25:14 as the ordinal of its work slots. Both are checked against the image
  that the DECODE wrote before any bit is flipped.
* ``pen_regs.h`` is expected to name the new counters
  ``PEN_STAT_LOCATED`` and ``PEN_STAT_OUT_ERRORS_DETECTED``, after the
  pattern of the other counters.

7.1 Chosen SRAM words
---------------------

Each ``flip*`` test flips one word that the job is bound to read. The word
is chosen from the word layouts of the unit specification (section 8.1 for
``pen_peel``, section 11 for ``pen_gfinv``, section 13.2 for ``pen_xeng``),
so the flip tests rest on those tables. The words and the moment of the flip are listed in the table below. A sticky flip is applied again after every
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
check state         word c div 2 of bank       sticky, erasure      all k
                    c mod 2, c as above        bitmap read to
                                               first segment read
queue and record    0 (record entry 0)         first segment read,  erased
                                               T = 1,024            sources
failed segments     a segment other than the   first segment read   all k
                    one failing its CRC        of attempt 1
symbol buffer       lane 0 word 0 (slot 0,     sticky, data phase   erased
                    beat 0)                                         sources
CRC value           word v, v the first        sticky, data phase   erased
(pen_xeng_crc)      received segment read                           sources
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
recovery matrix,    8 j + 7, j the highest     sticky, middle of    erased
location            received segment           location to the      sources,
                    (``rscheck_flip*``)        next bitmap read     located
                                                                    one free
==================  =========================  ===================  ==========

The edge and pointer words follow the pool layout of the unit specification.
The first variable inactivated is the lowest erased variable that plain
peeling leaves unresolved. Record entry i is word i of the queue and record
RAM, and segment v is word v of the variable state, failed-segment and
CRC-value RAMs.

The CRC state of ``pen_xeng`` is two RAMs: the stripe-state RAM of
``pen_xeng_claim`` and the CRC-value RAM of ``pen_xeng_crc`` (unit
specification, section 13.2). The flip tests above flip the CRC-value RAM. A
flip in a stripe-state word has no top-level test, because whether a flip in
a stale word is found or swept away is left free. ``test-xeng`` flips both
RAMs (section 11).

8 Status
========

Figures of the current RTL are given in the README, each with the make target
that measured it.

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
source labels       the source label of each source below the rank equals
                    the harness's own solution of the transposed transform,
                    zero at and above the rank and in a phase without
                    label entries
idle                low in the cycle after a row or test is accepted and in
                    the cycle after a label entry, high before each
                    ``i_start``
reset               ready outputs low in every reset cycle, test and query
                    valids low from the second
==================  ==========================================================

The harness finds the expected source labels without the model's transforms.
With S the sources and P the pivot columns, the pivot rows restricted to P are
the identity, so the transform is the inverse of S restricted to P, and the
source labels x solve, for each pivot column p, the XOR of x[s] over the
sources with bit p set equal to the label sum of column p. The harness solves
this system by Gauss-Jordan elimination over GF(2). After the rows and
tests, most cases send one to three label streams, alternating whole streams
of columns 0 to 127 one a cycle with streams of random columns at a random
rate, before the queries.

The cases are listed below.

=========================  ===================================================
Case                       Content
=========================  ===================================================
labels_worked_case         rows {0,1}, {1,2} and {0,2} over 3 columns, label
                           entries on columns 0, 1, 2 and 5, source labels
                           compared with values worked by hand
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
labels_full_rate*          label entries every cycle at rank 128 and at rank
                           90 of 128
rate_rows                  200 rows and 200 tests offered every cycle
=========================  ===================================================

The rates of
``rate_rows`` are given in the README with the make target that measured them.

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
The target also builds the testbench at the reduced size of the layout build
(``LINT_PARAMS_reduced`` of the Makefile), which runs the ``reduced_*`` cases
alone. RESUME phases from an ELIM image run against a harness model of
``pen_inact`` and ``pen_dense``, which also checks that every command offered
to it stays offered, unchanged, until it is taken, in every phase including
stopped ones.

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
residual            a CHECK phase reports the model's residual count
                    (``residual_info``), lists its checks in check order
                    behind the record, and the checks it keeps as pivots give
                    H' through the model's ``residual_info_pivots``, which
                    fails unless they are independent and span the erased
                    columns. The listed checks equal the model's residual
                    rows in that basis, and the detectable and locatable
                    segments equal those of the model's own basis
location            the target is the XOR of the labels of the residual
                    checks that an error in one received segment fails. The
                    result and segment equal those that the model's label
                    sums in the engine's basis give, every received word of
                    the label RAM holds its label sum, the failed-segment
                    store gains exactly the located segment, and the
                    structure-phase result is unchanged
==================  ==========================================================

The residual checks that a CHECK phase picks depend on which check resolved
which variable, so the harness never compares them with a fixed list. Their
number, the detectable segments and the located segment do not depend on it,
and the label sums are compared in the basis of the engine's own pivots.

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
hazard_0, hazard_1         two hub checks decremented by a run of resolutions
                           one every two cycles, so each decrement reads its
                           check before the previous write-back, and pair
                           variables that are the only erased variable of two
                           adjacent checks (one in each bank), so the second
                           check is popped while the first resolution's
                           decrement is in flight. hazard_0 runs with ideal
                           ports and must count at least 16 forwarded
                           decrements and 12 stale pops with the emptying
                           decrement in flight, hazard_1 runs with
                           backpressure
rate_*                     peeling rate of 2,048-segment IRA and LDPC codes
                           with ideal ports. rate_ira_2048_decode must see an
                           edge pass an older edge of the other bank
crc_attempt_*              failed segments erased at the intake of later
                           attempts and cleared by the next job
check_residual_*,          CHECK phases of 40 random codes, with no erasures,
check_no_erasures,         everything erased, rank deficiency, 38 and 129
check_all_erased,          needed inactivations and more than 4,096 erased
check_rank_deficient_*,    segments
check_forced_inact_*,
check_cap_erasures
check_abort_*,             ``i_abort`` or reset in a CHECK phase, and two
check_chk_ram_flip2        flipped bits in every check word, each then a
                           checked phase
locate_*                   location on 48 random codes, 24 that peel and 24
                           that need inactivation, each leaving residual
                           checks, with the target of a random received
                           segment (every eighth one of a segment that no
                           residual check sees)
locate_rank_deficient_*    pairs of variables on the same checks, both erased,
                           so a column is free and residual checks remain
locate_cap_inact           location after the 129th inactivation, on the kept
                           result
review_ee1_*,              the design review's cases EE1 (an error on segment
review_ee2_*               3) and EE2 (errors on segments 6 and 3), each
                           expected LOC_MANY from H'
locate_then_retry          a located segment erased by the next attempt
locate_after_stale_fails   six failing checks reported in the cycles just
                           before ``i_start``, whose labels must not reach the
                           target of the location that follows
label_ram_flip*            one and two flipped bits in every label word as the
                           compare starts, then a checked location
locate_row_ecc,            an uncorrectable row list entry, record word or
locate_ecc_*,              variable word, ``i_abort`` and reset during
locate_abort_*,            location, each then a checked location
locate_reset_*
team_code_locate_p40_*     location cost on the team code at 0.40 with ideal
                           ports
resume_elim_abort_vrow_*,  ``i_abort`` 0 to 12 cycles after the first arrival
resume_elim_abort_at_*     row, and 0 to 800 cycles after the start, of an
                           ELIM RESUME whose arrivals are 60% of the open set,
                           with ``pen_inact`` ready in 30% of cycles, then a
                           checked phase. No command is left with the model
                           after ``done``
resume_elim_load_index_*   a state load word at index v + 8,192, for a
                           variable v that is not open, among the open
                           entries. The variable state and failed-segment
                           words at that index modulo the RAM depth must not
                           change, and the phase must give the result of the
                           load without that word
reduced_*                  three ELIM RESUMEs, the two groups above and a
                           DECODE, in the reduced-size build, where index
                           v + 8,192 names the word of variable v
=========================  ===================================================

The rates of ``rate_*`` and ``team_code_*`` are given in the README with the
make target that measured them.

11 Other unit testbenches
=========================

The remaining unit targets of ``make test`` are listed below. Each drives its
unit alone from a C++ harness in ``dv/units`` (``test-model`` runs the
reference model's own tests), starts from random flop state with assertions
on, and compares with the reference model or an independent computation.

======================  ======================================================
Target                  Content
======================  ======================================================
``make test-axi``       ``pen_axi``: requester ports, read reordering by ID,
                        4 KiB splits, outstanding limits, error responses,
                        bit flips in the reorder buffer, reset under traffic,
                        and the sustained read rate (``rd_throughput``)
``make test-edac``      ``pen_edac`` wrappers: every single bit and a set of
                        bit pairs of a word flipped, corrected and detected
                        words, event outputs
``make test-gfinv``     ``pen_gfinv``: recovery matrices of every RS table
                        shape against the model, with solutions checked by
                        galois, erasures 0 and 230 of the systematic
                        (255, 223) table, reset and abort in mid-inversion
``make test-xeng``      ``pen_xeng``: random programs, RS-like chains with
                        four busy lanes, the record walk, CRC checks with a
                        corrupted trailer, the fence, SLVERR on reads and
                        write responses, abort with 16 reads in flight,
                        clears of unwritten slots after reset. For the CRC
                        state: the trailer beat read once per segment and
                        attempt, claims across two epoch wraps at 64
                        segments, reset with claims in flight, single and
                        double bit flips in the CRC value, a double bit flip
                        in a stale stripe-state word, a single bit flip in a
                        stripe-state word counted once over five later reads
                        that do not claim the stripe, CRC across one-beat
                        last stripes in RS order, a CRC failure on the
                        last read with the check trailing the read data, and
                        an abort that meets a beat waiting in the CRC head
                        register for its CRC-value read. For TEST: zero and
                        non-zero slots, one non-zero bit in the first, a
                        middle or the last word, short last stripes over
                        stale words, failures in two of four stripes, TESTs
                        right behind updates of their slot, poisoned words,
                        TESTs at one word a cycle among SLOTs and FETCHes,
                        abort with TESTs queued, random programs with TESTs,
                        ``o_check_failed`` low from the cycle after
                        ``o_done`` with a failing phase followed by a failing
                        and a clean one, each offered in and after the cycle
                        of ``o_done``. FETCHes with ``crc`` and no valid lane
                        over every stripe of some segments, among ordinary
                        FETCHes of others, with good and bad trailers: the
                        failed segments, every beat read and every slot
                        against the model, and read timing equal to the same
                        program with one lane on each.
                        The operation port closed in every reset cycle, from
                        idle and in mid-traffic, and an operation offered
                        from the first cycle after reset taken and executed
``make test-inact``     ``pen_inact`` label array against a model of the
                        commands of section 9 of the unit specification:
                        a worked case, LABELs next to an LSEND, a start that
                        clears the array, an LSEND behind rows held by
                        ``pen_dense``, corrected and uncorrectable vectors
                        with the error flag and SEC-DED events, random
                        programs of every command with random readiness of
                        ``pen_dense``, and reset in mid-stream
``make test-regs``      ``pen_regs``: reset values, the register map of the
                        interface specification, every statistics counter
                        saturating at 0xFFFFFFFF (``saturate_each``), the
                        largest increment of every source from just below
                        full, a clearing write in the same cycle as an event
                        (``clear_with_event``, ``clear_largest``), a random
                        event stream against a counter model, and reset with
                        counters full
``make test-sched``     ``pen_sched`` in the data phase of RS DECODE jobs
                        without TRAILERS or CHECK: the operation stream
                        against the program of section 12.4 of the unit
                        specification computed by the harness (FETCH chains
                        with their lanes, loads and coefficients, SLOT
                        clears, STOREs, END), variable state reads of all n
                        segments in index order, and the stream rule on the
                        variable state and operation ports, with random
                        stalls of both, zero columns and a stripe that no
                        column feeds. Stopped programs: RS DECODE jobs whose
                        chains have eight groups, aborted after each of
                        their first 40 operations and at groups that leave
                        a chain open, an uncorrectable recovery matrix
                        word, and binary DECODE jobs aborted or stopped by
                        an uncorrectable record or variable state word. The
                        stream must end with one END outside any chain, and
                        at most six operations may start after the stop
``make test-scrub``     ``pen_scrub``: every word of every valid slot read and
                        none outside, single errors written back once,
                        a double error losing its slot, a load between a
                        scrub read and its return, loads during the walk,
                        held ports, the interval, and reset with a write-back
                        pending
``make test-state``     ``pen_state`` against images, bitmaps and CRCs that
                        the harness writes from interface section 11: loads
                        of ELIM and ERASURES images with every variable
                        state and vector write checked, every BAD_STATE cause
                        that the header check and the CRC detect (changed
                        header fields with a valid CRC, flipped bitmap, body
                        and header bits), reserved bits ignored, saves of
                        DECODE, RS and RESUME states compared beat by beat
                        with the model image and its generation word, the
                        write order body, header, generation word with each
                        step after the responses of the one before, saved
                        images loaded back, the generation after 0xFFFFFFFF,
                        the 5,381-beat image, the generation clear, SLVERR
                        and uncorrectable beats at every beat of a load,
                        uncorrectable variable state and vector words and
                        SLVERR on every write command of a save, aborts of
                        loads and clears at many cycles, reset in mid-load,
                        mid-save and mid-clear with an operation in the first
                        cycle after it, and neighbours always and seldom
                        ready. Every request to a neighbour must stay
                        presented, unchanged, until it is taken, also across
                        a stop
``make test-model``     the reference model: record fields, structure phases
                        against the rank rule with galois, RS root and
                        systematic tables, capacity rules, and CHECK
                        decoding of binary and RS profiles (section 12)
``make test-top``       the top-level tests of sections 2 to 5
======================  ======================================================

12 Reference model of CHECK decoding
====================================

The model forms the residual parity-check matrix H' of each attempt by its
own Gauss-Jordan elimination of the erased columns (``residual_info`` in
``dv/model/pen_model_check.cpp``), without the decoding program. Row r of H'
is a check that is not one of the model's pivots plus the pivot rows that
cancel its erased variables, and it carries that check's label. Under a
capacity flag the system holds only the checks whose erased variables plain
peeling resolves. The engine's H' can be another basis of the same row
space, because its pivots follow the peeling order. ``residual_info_pivots``
gives H' in the basis that a given pivot set fixes, so a unit testbench that
reads the record and the dense pivot sources of ``pen_peel`` gets the
engine's own label sums.

The predictions below hold in every basis, and the model makes only these.

* A stripe fails when some byte of it gives a non-zero syndrome, so the
  first failing stripe and the detection of any error pattern are exact.
* A segment is located when every non-zero bit-plane syndrome of the first
  failing stripe is one vector s and exactly one received segment has s as
  its column. A single wrong segment, or several with equal error bytes at
  the same offsets, are predicted so.
* The model also locates by label sums in its own basis, as the
  specification defines it, and marks the prediction inexact where the two
  disagree (a label collision in its basis).

Where the stripe holds more than one distinct syndrome and a retry is left,
the failing set depends on the basis and ``Prediction::check.exact`` is
clear. ``check.outcomes``, ``check.may_write`` and
``check.wrong_write_possible`` then bound every run. The model visits every
location the engine could make (any received segment with a non-zero
column) while at most 400 erased sets are needed, and ``check.bounded`` is
set. Past that it uses the rule that erasing a set S of received segments
hides the errors exactly when every syndrome of the block lies in the span
of the columns of S, and searches the sets S of at most the remaining retries
that do not hold every wrong segment. That search covers at most 300,000
sets and assumes that the job stays below both capacity limits, with a
margin of four inactivations a located segment. Otherwise wrong writes are
reported as possible.

The model decodes the memory as it is, errors included. Every predicted
payload and trailer carries ``correct``, which is set when its value equals
the decode of the same erased set with the injected errors taken out
(``Faults::segment_errors``). ``check.errors`` gives each injected error its
detectability by the first attempt's H' and its fate (erased, CRC failure,
located, unseen at commit, present at ERRORS_DETECTED).

``make model-cer`` also prints, for each erasure probability, the mean
residual count of the team code and the fractions of received segments whose
single error is seen and located, from 20 patterns a point. It gave a mean
of 205.2 residual checks at 0.40, with every single error located up to 0.42.

The self-test checks the cases below, and ``dv/check/check_galois.py``
recomputes, for 63 dumped erased sets, the residual count, the row space of
H' as the left null space of the erased columns applied to the received
ones, the detectable and locatable segments and every label sum.

=========================  ===================================================
Case                       Content
=========================  ===================================================
labels and formats         λ(0) and λ(1), every label of 16,384 checks
                           distinct and not zero, the CHECK bit, the record
                           fields, ENCODE with CHECK, and CHECK on an RS slot
                           running with n − k residual rows
review case EE1            rank 1 short, c0 + c1 + c2 residual on segments 3
                           to 6, an error on segment 3 detected
review case EE2            segments 6 and 7 share their column in the model's
                           basis and in the structure phase's, so an error on
                           6 ends ERRORS_DETECTED with nothing located
single errors              five codes of 32 to 256 segments: located segments
                           decode as if erased, shared columns end
                           ERRORS_DETECTED, unseen errors commit, and the
                           structure phase's basis locates the same segments
residual values            each row of H' equals the plain sum of its check
                           over the block that the model's pivots decode
no skipped data phase      no erasures, parity lost without RESTORE_PARITY and
                           nothing determined, with and without an error
unseen errors              no residual check: parity written wrong and flagged
two errors                 detection at retry limit 0, bounds with retries,
                           equal errors by the XOR of their columns, errors
                           in different stripes located one an attempt
CRC first                  a CRC failure and a hidden error in stripe 0, retry
                           limits 0, 1 and 2, and read errors before and after
                           a failing stripe
capacity                   the 129th inactivation and more than 4,096 erasures:
                           the narrower residual count, unseen and located
                           errors
=========================  ===================================================

12.1 RS profiles
----------------

For an RS profile the model eliminates the erased columns from the whole
table by Gauss-Jordan, with pivots on the erased columns in ascending order
and the lowest unused row as each pivot (``rs_residual_info`` in
``dv/model/pen_model_struct.cpp``). The s = n − k − e rows it does not use
form its H', and s is 0 when e exceeds n − k or the erased columns are
dependent. Location compares the syndrome of the first non-zero byte of the
first failing stripe with every non-zero received column by the cross
products of the specification and is tried only with s ≥ 3. Because
proportionality holds in every basis, every RS prediction is exact, except
where a read error lies after the failing stripe of an attempt without
trailers. ``check.outcomes`` then holds BUS_ERROR beside the model's own
outcome.

The self-test runs the directed cases below on the (64, 56) systematic
table with 1,024-byte segments, and the s = 1 and s = 2 cases on the
(255, 223) root table.

=========================  ===================================================
Case                       Content
=========================  ===================================================
s = 2 and s = 1            one and two wrong segments end ERRORS_DETECTED with
                           nothing located at retry limit 2 (review case
                           EE3), and a clean block is COMPLETE
s = 0                      e = n − k: the error is unseen and the decoded
                           values are flagged wrong. e > n − k: PARTIAL with
                           no data phase and residual 0
no erasures                every segment read and residual n − k, a wrong
                           source located and rewritten, ERRORS_DETECTED at
                           retry limit 0, scratch for the located segment
parity errors              parity-only loss keeps its data phase and needs e
                           scratch slots, a wrong parity segment is located
                           and written only with RESTORE_PARITY
CRC first                  a CRC failure and an undetected error in stripe 0
                           with trailers (review case EE4), retry limits 0, 1
                           and 2, every segment read whole
two stripes                errors in stripes 0 and 2 located one an attempt,
                           and ERRORS_DETECTED at retry limit 1 with reads up
                           to the end of stripe 2
one stripe                 two errors in one byte column locate nothing, two
                           at different bytes are located one an attempt
retry limits               one error with limits 0 and 2
read errors                before the failing stripe BUS_ERROR, after it
                           both outcomes allowed
random                     16 erased sets of s ≥ 3 per table, for the root
                           and systematic forms of all four RS codes: one
                           wrong segment is located at its byte and the
                           block rewritten correctly, two wrong segments in
                           one byte column locate nothing. Four sets each
                           of s = 1 and s = 2 end ERRORS_DETECTED
=========================  ===================================================

The random cases also dump, for each first attempt, the model's H', the
byte column at the failing byte, the syndrome and the located segment
(256 cases). ``dv/check/check_galois.py`` takes a basis of the left null
space of the erased columns from galois, applies it to the table, and
checks that the model's H' and syndrome are that basis changed by one
invertible matrix and that location in that basis picks the same segment.
``dv/check/check_reedsolo.py`` decodes each column with reedsolo given the
erasure positions. With one wrong segment reedsolo must find that segment
alone and the model must have located it. With two, the model must locate
nothing and reedsolo must fail or find more than one position, the two
wrong segments themselves once s ≥ 4 puts them within its decoding radius.

13 Mutants
==========

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the sources under ``build/mutants`` and runs the row's test on that copy.
The rows are deliberate test bugs, and the design itself is never changed.
``dv/mutants/draw.sh`` draws the lines of a unit with shuf from a seed,
outside declarations and assertions, and gives each line the first operator
of ``dv/mutants/operators.txt`` that applies to it. A line that holds a
condition or names a valid, ready, busy, done, start, count or pointer signal
is a control line, and any other line is a data line. A row is killed when
its test fails, whether by a check of the harness, an assertion or the
testbench's cycle watchdog. A build error or a wall-clock time-out is no
kill. A row whose test reads ``equivalent`` is run by
``dv/mutants/equiv/run.sh`` instead, which proves it with eqy, and only a
full proof counts. ``dv/mutants/equiv/proofs.txt`` gives the argument of each
proof. A top-level row whose fault hangs its test passes a cycle watchdog of a
few times the test's length on the design in ``ARGS``. Row 30 stops every
token push of ``pen_sched``, and ``decode_small`` runs under a watchdog of
25,000 cycles, against 5,401 cycles on the design.

13.1 Rows of CHECK decoding
---------------------------

Rows 46 to 55 were drawn with seed 59 over the units whose CHECK logic is
final: the four files that CHECK decoding added to ``pen_peel``
(``pen_peel_resid``, ``pen_peel_locate``, ``pen_peel_label`` and
``pen_peel_lram``), ``pen_inact``, ``pen_dense`` and ``pen_regs``. The draw
took no line of ``pen_peel_resid`` or ``pen_peel_label``. The rows of the
other units that CHECK decoding changed are those of section 13.2. The results below are those of
``dv/mutants/run.sh 46 47 48 49 50 51 52 53 54 55`` with ``MUTANT_JOBS=2``.
Eight rows are killed, two are proved equivalent, and none is waived.

====  =====  =======  ======================  ===========================  ==============================
Row   Unit   Class    Line                    Fault                        Result
====  =====  =======  ======================  ===========================  ==============================
46    peel   control  pen_peel_lram.sv:151    write-back register loaded   killed by ``test-peel``, label
                                              on reads, not updates        sums differ from H'
47    peel   control  pen_peel_locate.sv:513  row request never raised     killed by ``test-peel``,
                                                                           location watchdog
48    peel   data     pen_peel_lram.sv:153    label update by OR           killed by ``test-peel``, label
                                                                           sums differ from H'
49    peel   data     pen_peel_locate.sv:500  source entry popped by a     killed by ``test-peel``,
                                              probe not issued             ``a_no_underflow``
50    inact  control  pen_inact.sv:324        label stream valid set by    killed by ``test-peel``,
                                              reset and ``i_start``        ``a_lsend_order``
51    inact  data     pen_inact.sv:305        label array loop one         proved equivalent at full size
                                              column past its end          (``mutant_51.eqy``)
52    dense  control  pen_dense.sv:313        source labels updated        killed by ``test-dense``,
                                              without a label entry        source labels differ
53    dense  data     pen_dense.sv:323        free columns by OR           killed by ``test-dense``,
                                                                           determined bits differ
54    regs   control  pen_regs.sv:217         counter select held at zero  killed by ``top-run
                                              out of reset                 TEST=stats_counters``,
                                                                           ``a_stat_sel_held``
55    regs   data     pen_regs.sv:299         ring register flag reset     proved equivalent for transfers
                                              to one                       that start after reset
                                                                           (``mutant_55.eqy``)
====  =====  =======  ======================  ===========================  ==============================

Rows 49, 50 and 54 stop on an assertion of the mutated module or of its FIFO
before any check of the harness fails. Whether the harness checks alone
would catch them was not run. For row 50 they would not in ``test-peel``,
because the extra label entry after each ``i_start`` meets the pivot bits
that the same ``i_start`` clears in ``pen_dense``. ``make test-inact``
rejects a label entry that no LSEND asked for, but on this row it also
stopped on ``a_lsend_order`` first.

In row 51 the added pass of the loop writes ``label_r[128]``, which lies
outside the array and is discarded. The two netlists that eqy reads differ
only in generated names.

In row 55 the flag is reloaded in every setup phase, so its reset value can
reach only an access phase that follows no setup phase out of reset. Both
sides of the proof wrap ``pen_regs`` in ``pen_regs_apb_env``
(``dv/mutants/equiv``), which passes an access phase only in the cycle after
a setup phase out of reset. The flag and the wrapper's flop are left
unmatched, so each partition holds both flops, and the partitions are proved
by SymbiYosys with smtbmc to a depth of 5. The sat strategy of eqy is not
used here, because it also passed a control whose gate side loads the
inverted flag. With the SymbiYosys strategy that control fails, and so does
the mutant without the wrapper. An APB transfer held across a reset is
therefore not covered by the proof. Such a transfer is refused with PSLVERR
whatever the flag, because the other address checks reset to refuse an
access phase that follows no setup phase (``reg_reset_held_access``).

13.2 Rows of RS CHECK decoding
------------------------------

Rows 56 to 66 were drawn with seed 67 over the units that CHECK decoding of
RS codes changed: ``pen_gfinv`` (with ``pen_gfinv_locate``), ``pen_xeng``,
``pen_sched``, ``pen_jobq`` and ``pen_top``. The results below are those of
``dv/mutants/run.sh`` on these rows. Eight rows are killed, three are proved
equivalent, and none is waived.

====  =====  =======  ========================  ===========================  ==============================
Row   Unit   Class    Line                      Fault                        Result
====  =====  =======  ========================  ===========================  ==============================
56    gfinv  control  pen_gfinv_locate.sv:353   located segment taken from   killed by ``test-gfinv``,
                                                the second match             located segment differs
57    gfinv  control  pen_gfinv.sv:470          table request raised by      killed by ``test-gfinv``, table
                                                ready alone                  read on the wrong slot
58    gfinv  data     pen_gfinv_locate.sv:301   lane compare loop one lane   proved equivalent
                                                past its end                 (``mutant_58.eqy``)
59    gfinv  data     pen_gfinv.sv:484          segment walk counts down     killed by ``test-gfinv``, cycle
                                                                             watchdog
60    xeng   control  pen_xeng_exec.sv:806      end flag raised on an idle   killed by ``test-xeng``,
                                                pipeline                     ``a_intake_empty_at_flush``
61    xeng   data     pen_xeng_exec.sv:486      beat counter steps           killed by ``test-xeng``, cycle
                                                backwards                    watchdog
62    sched  control  pen_sched.sv:630          RS walk ignores stalls of    killed by ``test-sched``,
                                                the variable port            request dropped before ready
63    sched  data     pen_sched.sv:459          bitmap head token loses its  proved equivalent
                                                last flag                    (``mutant_63.eqy``)
64    jobq   control  pen_jobq.sv:584           slot busy bit never set      killed by ``top-run
                                                                             TEST=scrub_double``, LOAD ends
                                                                             COMPLETE, not POOL_CONFLICT
65    jobq   data     pen_jobq.sv:582           earlier loads no longer      proved equivalent while a load
                                                reserve the slot, aborts do  is checked (``mutant_65.eqy``)
66    top    control  pen_top.sv:443            row responses never          killed by ``top-run
                                                accepted                     TEST=check_one_peel``, cycle
                                                                             watchdog
====  =====  =======  ========================  ===========================  ==============================

Lines are those of the drawing commit, and ``dv/mutants/apply.py`` follows
each of them to the current source. Rows 60 and 61 run ``test-xeng`` with
``XENG_ARGS=+first_failure``, which stops the testbench at its first failing
test. Row 61 otherwise runs every test of the unit to its watchdog. Row 66
hangs every binary job in its structure phase, and its test runs under a
cycle watchdog of 300,000 cycles, against 84,582 cycles on the design.

Row 62 passed ``rscheck_one`` and every other   top-level test that was run,
because ``pen_peel`` holds the variable port only while it is busy, and the
job queue never runs a structure phase beside an RS data phase. The unit
testbench ``make test-sched`` stalls that port and sees the request change
before it is taken. Row 63 clears the flag only of head tokens, which
``pen_sched_gen`` never reads. The token FIFO array is left unmatched, and
each partition is proved with ``abc pdr``, because k-induction cannot bound
how long a differing entry is held.

Row 65 holds only while a load is checked, so the proof wraps ``pen_jobq``
in ``pen_jobq_load_env`` (``dv/mutants/equiv``), which passes the slot busy
vector only then. The invariant the proof relies on, that every job posted
before a running load is a DECODE or ENCODE, is ``p_load_earlier_coding`` of
the job queue checker, proved in the job queue tasks of ``make formal``.
That the loader samples the vector only while ``pen_jobq`` waits for the
load is ``p_load_check_wait`` of ``pen_jobq_load_sva``, proved in the same
tasks under the loader's rule ``e_load_check_in_load`` (its check state lies
between the accepted request and its done). The rule is checked on the real
loader in every top-level test. That the check state is the only state in
which the loader reads the vector is read from ``pen_codemem_load``, where
the vector enters one expression (``overlap``), used only in that state.

13.3 Test bugs of the added top-level tests
-------------------------------------------

The top-level tests of the halts between phases, the errors at the end of a
commit, the RS CHECK parity-only loss, the located RS errors of
``random_mix_rscheck`` and the location tests placed by JOB_STATUS were each
run against a copy of the RTL with one deliberate test bug, made outside the
repository in ``pen_jobq_exec.sv``. These bugs are not rows of the mutant
table above, and ``make mutants`` does not run them. Each was built like
``make top-build``, with the checkers of ``formal/sva`` bound in, and run on
seed 1 of its test (seed 11 for ``random_mix_rscheck``). The results are
listed in the table below.

===  ===================================  ==============================  ================================
Bug  Change                               Test                            Result
===  ===================================  ==============================  ================================
1    halt at the end of the structure     ``halt_structure_end``          killed by ``e_exec_done`` of the
     phase keeps the state                                                job queue checker, without the
                                                                          checkers by ``a_coding_running``
                                                                          of ``pen_jobq``, and with
                                                                          assertions off by the wait for
                                                                          the halt, which timed out
2    halt in the scratch check keeps the  ``halt_scratch_check``          killed by ``e_exec_done`` of the
     state                                                                job queue checker
3    halt at the end of failed-segment    ``halt_mark``                   killed as bug 1
     marking keeps the state
4    bus error at the end of a commit     ``commit_bus_error``            killed, COMPLETE records where
     not taken                                                            the model gives BUS_ERROR
5    ECC error at the end of a commit     ``commit_ecc_error``            killed, COMPLETE where the
     not taken                                                            model gives ECC_ERROR
6    RS CHECK job that lost only parity   ``rscheck_parity_no_scratch``   killed, SCRATCH_TOO_SMALL where
     and has no residual check not sent                                   the model gives COMPLETE
     to its bitmap
7    halt in the scratch check ignored    ``halt_scratch_check``          killed: the job halted in
                                                                          SCRATCH shows DATA and issues
                                                                          41 data-phase requests
8    location shown as DATA in            ``rscheck_abort_location``,     killed, JOB_STATUS never shows
     JOB_STATUS                           ``rscheck_reset_location``,     location
                                          ``rscheck_flip2_matrix``
9    a stop left out of the test that     ``rscheck_abort_location``,     not killed: a location stopped
     ends location                        ``check_abort_location``        by the ABORT answers with no
                                                                          match, and that arm gives
                                                                          ABORTED, so the change had no
                                                                          effect in these runs
10   outcome of a stop in location not    ``rscheck_abort_location``,     killed by
     taken                                ``check_abort_location``        ``e_exec_stop_outcome`` of the
                                                                          job queue checker
11   every failing RS residual check      ``random_mix_rscheck``          killed, ERRORS_DETECTED where
     ends the job without location                                        the model gives COMPLETE, and no
                                                                          RS segment located on either
                                                                          table form
===  ===================================  ==============================  ================================

The results of bugs 2 and 7 are those of the test as it now stands, which
places the halt in the SCRATCH cycle by JOB_STATUS and STATUS reads
(interface specification section 8). Bugs 2 and 7 were run on a Verilator
build of the RTL with type-II hybrid ARQ. The earlier form of the test
searched for the last release without a segment read and did not kill
bug 7.

14 Type-II hybrid ARQ: RS images, random chains and cycles
==========================================================

14.1 RS images in the model
---------------------------

On an RS profile the model takes the segments of the erased set X of the
last attempt as determined together or not at all, as interface section 11.2
states. They are determined when the attempt inverts the table, which it
does when X holds a source segment, or when X is not empty under
RESTORE_PARITY, and when the inversion finds the columns of X independent
over GF(2^8) (``rs_image_determined`` in ``dv/model/pen_model_struct.cpp``).
Otherwise the open set and the invalid set of the image both equal X. The
erased count is never used, because a table that is not MDS can make two
columns dependent with fewer than n − k erasures.

The self-test (``make test-model``) runs DECODEs with KEEP on four tables:
the (15, 11) systematic table of the cases, a systematic (16, 14) table whose
2x2 minor on source columns 3 and 9 is singular, a (20, 16) table with the
same singular minor in rows 0 and 1 only, and a (20, 16) table whose column 9
is a multiple of column 3. Each takes nine erased sets (none, parity only,
single sources, the pair 3 and 9 with and without more segments, n − k and
n − k + 1 segments), with and without RESTORE_PARITY, and a chain on the
singular pair that brings back segment 9 and writes segment 3.
``dv/check/check_galois.py`` recomputes the written, open and invalid sets
of the 73 dumped images from the rank of the erased columns in galois. A
hand-changed open set in the dump was reported as a failure.

14.2 Top-level tests
--------------------

The tests below are listed in ``dv/top/tests.list``. Each checks every record,
bitmap and segment write against the model, the image and generation word
of every job with KEEP (``check_state``), the writes of every RESUME against
the memory before it (``check_resume_writes``), the write order of the
images (``HarqMonitor``), each chain against a decode of everything received
(``check_chain``), and STAT_RESUME, STAT_KEPT and the BAD_STATE counter.

=========================  ====================================================
Test                       Stimulus and checks
=========================  ====================================================
rs_keep_singular_minor     the (16, 14) table with the singular minor, 512-byte
                           segments with trailers: a DECODE with KEEP erasing
                           sources 3 and 9 ends PARTIAL without a segment read,
                           with both in the open and the invalid set; a RESUME
                           with KEEP from its image, segment 9 arrived, writes
                           segment 3 and leaves both sets empty; a last RESUME
                           without KEEP writes nothing
rs_keep_dependent_columns  a (20, 16) table whose column 9 is a multiple of
                           column 3: a DECODE with KEEP and RESTORE_PARITY
                           erasing 3, 5 and 9 writes none of them, although the
                           inversion finds pivots for two, and keeps all three
                           open; a RESUME with segment 9 arrived writes 3 and 5
rs_keep_no_inversion       the table of ``rs_keep_singular_minor``: DECODEs
                           with KEEP that erase nothing, two parity segments or
                           one without RESTORE_PARITY keep X open and invalid,
                           with RESTORE_PARITY the parity is written and the
                           image is empty, and a RESUME of the lost parity
                           without arrivals keeps it open
random_mix_harq            seeds 1 and 2, 28 steps: chains on two binary slots
                           (IRA (128, 64), triangular (96, 48)) and two RS
                           slots ((15, 11) systematic, (40, 8) root form), each
                           started by a DECODE with KEEP near the decoding
                           threshold or beyond n − k, and resumed up to four
                           times from its two state areas in turn with one to
                           six open arrivals, at times an invalid segment that
                           is not open or one that already has its value, and
                           under TRAILERS at times an open arrival whose
                           payload fails its trailer; a RESUME whose chain
                           still has a job running is posted at once or after
                           that job's record, at even odds; DECODEs and ENCODEs
                           on other blocks in between; the memory model's
                           latency jitter and backpressure of ``random_mix``
=========================  ====================================================

A RESUME posted behind a running job of its chain is predicted from the
image that job will write. Its memory snapshot is taken when that job's
record is read, which is before the RESUME is dispatched. Arrivals that the
stream writes into the block while earlier RESUMEs of the chain run are
entered into their snapshots, because they are the software's writes. A
flipped arrival that the model does not read, and so does not see fail its
trailer, is put right before the doorbell, because the engine would take it
as received with a wrong value. Seeds 3 to 8 were also run once: seed 3
drew no RESUME that adds a pivot and failed that check, and the others
passed. The stream fails
when it has drawn no RS RESUME, no RESUME that adds a pivot, no RESUME
behind a running job or no chain ending without KEEP.

14.3 Measurements
-----------------

The requirements set no target for RESUME jobs, and ``make top-harq-cycles``
prints the figures below on the memory model of section 5. Each test checks
its jobs against the model as ``make test-top`` does, and a figure is marked
invalid when its job did not end as the model predicts.

=======================  =====================================================
Measurement              Case
=======================  =====================================================
harq_team_decode_keep    team code, T = 1,024 with trailers, a pattern at
                         ε = 0.47 that ends PARTIAL within both capacity
                         limits: cycles, inactivations, rank, open segments
                         and image beats
harq_team_resume         RESUME without KEEP from that image with eight open
                         parity segments arrived
harq_team_union_decode   DECODE of the same block with the eight arrivals
                         received, the received set of the RESUME
harq_rs_decode_keep      RS (255, 223), T = 1,024, 34 erased with
                         RESTORE_PARITY: the DECODE with KEEP
harq_rs_resume           RESUME with two of them arrived, 32 decoded
=======================  =====================================================

The pattern and its arrivals are drawn from the seed by the model alone, so
``harq_cycles_team`` and ``harq_cycles_union`` use the same ones.

The figures below were measured by ``make top-harq-cycles`` on seed 1, and
every job ended as the model predicts. The team pattern erases 980 segments,
needs 32 inactivations and leaves rank 24, and its image has 641 open
segments. The RESUME added 7 pivots, determined 319 open segments and wrote
150 sources.

=======================  =========  ===========
Measurement              Cycles     Image beats
=======================  =========  ===========
harq_team_decode_keep    634,215    839
harq_team_resume         181,896
harq_team_union_decode   635,369
harq_rs_decode_keep      2,656      8
harq_rs_resume           130,101    8
=======================  =========  ===========

14.4 Test bug of the RS image rule
----------------------------------

``rs_keep_singular_minor`` is meant to fail on a copy of the RTL, made
outside the repository, whose image save marks every erased segment of an RS
job as determined when the erased count is at most n − k. This is a
deliberate test bug and not a row of the mutant table. On that copy the
DECODE's image holds empty open and invalid sets where the model holds
segments 3 and 9 in both, which ``check_state`` reports, and the RESUME then
finds segment 9 outside the invalid set and writes nothing. The copy was
built with Verilator and run on seed 1 of ``rs_keep_singular_minor``,
``rs_keep_no_inversion`` and ``rs_keep_dependent_columns``, and each of the
three failed: the DECODE wrote no bitmap bit where the model sets one, and
its image held empty open and invalid sets where the model holds the erased
segments.
