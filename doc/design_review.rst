.. ===========================================================================
.. design_review.rst : review findings and the tests that cover them
.. ===========================================================================

=============
Design review
=============

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second reading of the plan added the
cases R1 to R6. Each finding is listed in the table below with its failing
case, severity, the fix taken and the test or run that covers it. Test names
refer to ``make test`` (unit targets ``test-axi``, ``test-peel``,
``test-xeng``, ``test-gfinv``, ``test-regs``, ``test-model`` and the
top-level list of ``test-top``).
Where a finding is not covered yet, the table says so, and the gap is listed
in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR1
     - RS (255, 223) with 32 erasures needs 456,704 slot updates. A single
       array with one access a cycle takes about 913,000 cycles.
     - high
     - Symbol buffer in four banks, one per lane, each read and written every
       cycle. Slot s is in bank s mod 4, and the targets of one operation lie
       in different banks.
     - ``test-xeng`` (RS-like chains, which counts four busy lanes every
       cycle) and ``test-top`` (accept_rs).
   * - DR2
     - A single-ported reorder buffer caps reads at half a beat a cycle, and
       IRA encode grows to about 590,000 cycles.
     - high
     - Two-port reorder buffer, one beat in and one out every cycle.
     - ``test-axi`` (rd_throughput, at least 0.95 beat a cycle) and the
       encode acceptance run of ``test-top``.
   * - DR3
     - A recovery matrix stored one coefficient a word feeds one lane a cycle,
       and forming it on [V | H_K] costs about 250,000 multiply-accumulates.
     - high
     - Invert only V, build each column of M with 32 multipliers ahead of its
       use, four coefficients a word.
     - ``test-gfinv`` (recovery matrix of every table shape against the
       model, galois check of the solutions) and ``test-top`` (accept_rs).
   * - DR4
     - SLVERR on a read, or an uncorrectable buffer word, after a store burst
       was issued writes the bad beat, and commit gives it a valid trailer.
     - high
     - A bad beat poisons the slots it enters, no further operation is issued,
       and a write address goes out only when all its beats are on chip and
       checked.
     - ``test-xeng`` (SLVERR on the last read feeding a STORE, double bit
       flip in a gathered COPY beat), ``test-top``
       (data_read_error, ecc_double_xeng).
   * - DR5
     - With inactive w0 and w1 and one leftover row e0 + e1, w1 is free. A
       determined variable whose vector is e0 + e1 is computed from an
       unformed value.
     - high
     - Free inactive variables are taken as zero in the data phase.
     - ``test-model`` (rank-deficient cases), ``test-peel``
       (rank_deficient) and ``test-top`` (ml_free_dependent, the directed
       case, inactivation and ml_deficient).
   * - DR6
     - Two stores to one scratch slot on different IDs, in two attempts or in
       two passes, land in either order.
     - high
     - The fence also holds a write that overlaps an outstanding write.
     - ``test-xeng`` (fence: delayed STORE, FETCH of its range, second
       STORE), ``test-top`` (crc_retry_jitter).
   * - DR7
     - The systematic (255, 223) table with erasures 0 and 230 makes its
       first two rows singular on those columns.
     - medium
     - pen_gfinv pivots over all n − k rows.
     - ``test-model`` (root and systematic tables), ``test-gfinv``
       (erasures 0 and 230 of the systematic (255, 223) table) and
       ``test-top`` (rs_15_11, rs_64_56, rs_40_8 and rs_255_223 on both table
       forms with parity erasures).
   * - DR8
     - The scrubber invalidates slot 0 during a data phase, and a load into
       slot 1 at the same offsets rewrites rows still being read.
     - medium
     - Ranges stay reserved while the slot is valid or any job on it is queued
       or running. An uncorrectable profile word fails the running jobs.
     - ``test-top`` (ecc_double_profile, multi_profile, scrub_double,
       flip2_edge_col, flip2_edge_row, flip2_pointer).
   * - DR9
     - A stale coefficient vector from an earlier job is read after a later
       job's first inactivation.
     - medium
     - A zero-vector bit in the variable state.
     - ``test-peel`` (stale_vectors: back-to-back phases, with every TERM
       and TEST checked against the ordinals written in its own phase) and
       ``test-top`` (back_to_back, back_to_back_inact, and ecc_single_inact
       from random RAM state after reset).
   * - DR10
     - Eight 16-beat writes outstanding against a 150-cycle response give 0.77
       beat a cycle for commit.
     - medium
     - Commit copies use bursts of up to 64 beats.
     - ``test-top`` encode acceptance run with 150-cycle write responses.
   * - DR11
     - Check state and pivot rows need two cycles per read-modify-write on
       single-port RAM.
     - medium
     - The check state is split into two single-port banks (check c in bank
       c mod 2), each with a queue of four edges. A bank reads at most every
       other cycle and forwards the write its read missed, so the two banks
       take up to one edge a cycle. The resolving check takes no edge of its
       own variable, so there is no pivot edge.
     - ``test-peel`` (``team_code_p40`` reports 1.81 cycles a peeled edge,
       ``hazard_0`` counts forwarded decrements).
   * - DR12
     - An ENCODE of a code with more than 4,096 parity segments whose parity
       part does not peel encodes nothing.
     - medium
     - None. The capacity rule governs, the specification states the limit and
       the record reports it.
     - ``test-peel`` (capacity cases), ``test-top`` (cap_erasures).
   * - R1
     - A commit copy reads a scratch slot whose store is still gathering its
       beats, so no write is outstanding and old bytes are copied.
     - high
     - The fence holds a read against every earlier store from the moment the
       store operation is accepted.
     - ``test-xeng`` (fence: delayed STORE, FETCH of its range, second
       STORE), ``test-top`` (commit_fence).
   * - R2
     - A reload of slot 0 at its own offsets, with a DECODE posted after it,
       ends with POOL_CONFLICT or succeeds depending on fetch timing.
     - medium
     - Only jobs posted before the load hold the old ranges, and the target
       slot's own ranges are released when its load starts.
     - ``test-top`` (multi_profile).
   * - R3
     - A record crossing 4 KiB is written as two beats on different IDs, and
       the beat with the phase bit can land first.
     - medium
     - Beat 0 is written first, and beat 1, which holds the phase bit, only
       after beat 0's write response.
     - ``test-top`` (cq_cross_4k).
   * - R4
     - A failed or aborted job has no defined unrecovered bitmap and may leave
       segments part-written.
     - medium
     - The bitmap is always written for a dispatched job, listing every erased
       source segment not counted as written, or all bits when the erasures
       are unknown. Only complete jobs count segments as written.
     - ``test-top`` (slverr_stripe3, desc_read_error, the flip2 tests,
       abort_bitmap, abort_structure_team, abort_data_16, abort_commit,
       flip2_peel_var_late and sched_bitmap_check).
   * - R5
     - The scrubber reads never-written profile words after power-up and fails
       a good load.
     - medium
     - The scrubber walks only the ranges of valid slots that are not being
       loaded.
     - ``test-top`` (scrub_unwritten).
   * - R6
     - A 64-beat write meets an uncorrectable beat after its address has been
       issued.
     - medium
     - Each beat is checked again when read for the write channel, and the
       rest of the burst is sent with zero strobes before the job fails with
       ECC_ERROR.
     - ``test-xeng`` (double bit flip in a gathered COPY beat).

2 Review of the changed plan
============================

The plan was changed when inactivation, dense elimination and RS mode were
specified at the unit level: ``pen_dense`` holds its pivot rows in flops and
reduces a row in one step, coefficient vectors are formed in a pass after
peeling, the data phase gained pass-1 homes, a dense step and pass 2, the RS
structure phase became the erasure intake followed by ``pen_gfinv``, and the
datapath takes an abort. That plan was reviewed the same way, by a reviewer
who had no part in it and read only the requirements and the plan. The cases
A1 to A9 it found are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - A1
     - Checks {0, 1, 8} and {0, 1, 2, 9} with 0, 1 and 2 erased. Variable 0
       is inactivated, 1 is resolved with vector e0 and 2 with vector 0. With
       rank 0, variable 1 is not determined and loses its resolved bit, so a
       data phase that classes members by that bit leaves it out of the sum
       of 2 and writes 2 wrong.
     - high
     - Members are classed by their erased and inactive bits only, and a
       peeled variable is taken from its pass-1 home whether or not it is
       determined (unit specification 12.3).
     - ``test-top`` (review_undetermined_member, ml_deficient,
       ml_free_dependent).
   * - A2
     - The sweep starts while the last leftover row still waits to enter
       ``pen_dense``, so a test is reduced without that row and a determined
       variable is listed as unrecovered.
     - medium
     - The rank is read, and the sweep started, only once ``pen_inact`` and
       ``pen_dense`` are idle, and a TEST waits for every earlier ROW.
     - ``test-peel`` (rank-deficient patterns against the model).
   * - A3
     - A record entry whose other variables are all inactive clears its slot
       with a SLOT from the slot itself. After reset the slot holds random
       bits, reads as uncorrectable and fails a good job.
     - medium
     - A chain whose every group has coefficient 0 and ``load`` reads no
       source.
     - ``test-xeng`` (clears of unwritten slots after reset),
       ``test-top`` (review_zero_clear_after_reset).
   * - A4
     - Retry limit 0, source 5 erased and peeled, received segment 7 failing
       its CRC. The last structure phase resolves 5 and 7, and a bitmap phase
       that follows the resolved bits counts them as recovered although
       nothing was written.
     - medium
     - With ``failed`` no erased variable counts as written, so every erased
       or failed source bit is set and the counts are 0.
     - ``test-top`` (review_failed_bitmap, crc_last_read, scratch_small).
   * - A5
     - An ABORT with 16 reads in flight. Without an END, ``pen_xeng`` never
       answers, and a ``pen_sched`` that answers first loses the bitmap beats.
     - medium
     - ``pen_sched`` ends its program with an END at the next operation
       boundary and answers after ``pen_xeng``.
     - ``test-top`` (abort_data_16, abort_running).
   * - A6
     - An ABORT fetched while no phase runs (scratch check, between
       attempts, record write) holds ``o_abort`` with no phase to answer it.
     - medium
     - ``o_abort`` is raised only in a structure, data or commit phase. A stop
       between phases skips to the bitmap phase, and a job already in its
       bitmap phase counts as completed, so the ABORT ends NOT_FOUND.
     - ``test-top`` (abort_bitmap, abort_commit, review_abort_record).
   * - A7
     - A DECODE without RESTORE_PARITY that lost only parity segments needs
       ``erased`` scratch slots and runs a data phase that writes nothing.
     - low
     - Such a DECODE has no data phase and needs no scratch slots. The
       structure phase counts erased source segments, and the job goes
       straight to its bitmap phase when there are none.
     - ``test-top`` (review_parity_only, sched_parity_only,
       sched_parity_only_rs, parity_only_decode).
   * - A8
     - The rule that skips the data phase when nothing is determined read
       ``resolved`` 0 for RS jobs, whose ``resolved`` is always 0.
     - low
     - The rule names ``resolved`` for binary jobs and ``ok`` for RS jobs.
     - ``test-top`` (accept_rs, and rs_15_11 to rs_255_223, which run
       n − k + 1 erasures).
   * - A9
     - ``o_job`` was said to be stable for the whole job, although
       ``attempt`` and ``crc_erase`` change between attempts.
     - low
     - It is stable within a phase.
     - Assertion ``a_job_stable`` of ``pen_jobq_exec`` (sequence, block base
       and kind held for the whole job) in every ``test-top`` run.

3 Review of the release changes
===============================

The changes made for the release (the stripe-state RAM with its background
sweep and the single trailer read of ``pen_xeng``, the bitmap check pass and
the parity-only DECODE, and the two-bank check state of ``pen_peel``) were
reviewed the same way, by a reviewer who had no part in them and read only
the requirements and the changed specification. The cases B1 to B7 it found
are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - B1
     - k = 256, DECODE without RESTORE_PARITY, sources 5 and 200 erased and
       determined. The check pass is clean, the writing pass writes beat 0,
       and then source 200's variable state word reads uncorrectable. The
       general rule (a bit is set when the source is erased and not counted
       as written, and nothing counts as written after ECC_ERROR) sets bit 5,
       while the writing-pass rule keeps it clear, as beat 0 was written.
     - medium
     - The bit rule of interface specification section 7.2 names the
       writing-pass error as its one exception, after which every other bit
       keeps the value of the check pass.
     - ``test-top`` (sched_bitmap_check) for an error found by the check
       pass. A word that turns uncorrectable between the two passes is not
       tested, because no port marks the moment between them.
   * - B2
     - The bitmap was said to be readable at any time, but a beat not yet
       written holds earlier contents, and a beat dropped as uncorrectable on
       its way to memory keeps them.
     - low
     - Interface specification section 7.2 says that the bitmap is final once
       the record is visible, and that ``unrecovered`` counts the bitmap the
       engine decided, whether or not each beat reached memory.
     - The specification. The ``test-top`` check that each bitmap beat is
       written once with its final value, in every test.
   * - B3
     - Two bits flipped in a stale stripe-state word. The next job on that
       segment fails with ECC_ERROR or completes, depending on where the
       sweep is, and later jobs fail again, because the claim did not rewrite
       the word.
     - medium
     - A claim that reads an uncorrectable word writes it back as stale.
       Whether the first job sees ECC_ERROR or a clean word is left free in
       unit specification section 13.2.
     - ``test-xeng`` (double bit flip in a stale stripe-state word).
   * - B4
     - RS (3, 2) with T = 272 gives one-beat last stripes, and a CRC-value
       read could come before the write of the same segment's previous
       stripe.
     - low
     - None needed. A CRC-value read is issued only after the job before it
       has started, and a write takes the port ahead of a read. Unit
       specification section 13.2 states this.
     - ``test-xeng`` (CRC across one-beat last stripes in RS order),
       ``test-top`` (xeng_short_last_stripe).
   * - B5
     - The data phase could end before the compare of the last trailer, so a
       CRC failure on the last read would be missed.
     - low
     - None needed. ``o_done`` waits until the CRC check holds no job. Unit
       specification section 13.4 states this.
     - ``test-xeng`` (CRC failure on the last read), ``test-top``
       (crc_last_read, ml_crc_last_read, rs_crc_last_read).
   * - B6
     - Two pops of one variable from checks in the two banks, back to back.
       If the second pop's stale test read the variable state before the
       first pop's write, both would resolve the variable.
     - low
     - None needed. Every pop goes through the one variable state pipeline
       of ``pen_peel_var``, which issues a read at most every other cycle and
       none in a write-back cycle. A read can then miss only the write of the
       resolution just before it, and that word is forwarded from the last
       write, so the second pop finds the variable resolved and is dropped
       as stale. Unit specification section 8 does not state this.
     - ``test-peel`` (hazard_0 and hazard_1 pop each pair variable from two
       adjacent checks in different banks, and hazard_0 must count 12 stale
       pops whose emptying decrement was in flight. A second resolution would
       add a record entry and fail the check against the model).
   * - B7
     - With two banks, pushes can arrive every cycle, while pops and record
       writes use the same single-port queue RAM, and no priority or stall
       was stated.
     - low
     - None needed. The queue RAM takes one access a cycle: a record write
       first, then a push from an 8-entry push FIFO, then a pop read, which
       is issued only when both FIFOs are empty and the pop FIFO has room.
       The check pipeline stops while fewer than four push FIFO entries are
       free, and a push that finds the queue empty goes straight to the pop
       FIFO. Unit specification section 8.1 states only the last of these.
     - ``test-peel`` (hazard_0, hazard_1 and rate_ira_2048_decode, each
       against the model).

4 Review of errors-and-erasures decoding
========================================

The plan for DECODE with CHECK (residual checks, location by check labels
and the attempt that follows a located segment) was reviewed the same way,
by a reviewer who had no part in it and read the requirements and the whole
plan. The cases EE1 to EE6 it found are listed in the table below. Unless a
row says otherwise, the tests named are CHECK tests of ``test-top``
(``doc/verification.rst`` section 3.3), each against the model.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - EE1
     - Checks {0, 3, 4}, {0, 1, 2, 5} and {1, 2, 6} with segments 0, 1 and 2
       erased. Segment 0 peels, 1 is inactivated, 2 is resolved with vector
       e0, and the last check reduces to zero (rank 0). A rule that keeps
       only checks whose variables are all determined tests nothing, so an
       error in segment 3 is committed into segment 0, although that last
       check sees it.
     - high
     - Every check that is neither the check of a record entry nor a pivot
       source of the dense elimination is residual, whatever the determinacy
       of its variables, with free inactive variables taken as zero
       (interface specification section 10.1).
     - check_ee1 (the case in a (32, 16) code, ERRORS_DETECTED at retry
       limits 0 and 2), check_one_deficient (rank-deficient patterns with the
       error in a segment that only residual checks holding erased variables
       see), check_deficient_open (a rank-deficient pattern with the error in
       a segment that only residual checks holding an undetermined variable
       see, located).
   * - EE2
     - Checks {0, 1, 3}, {1, 2, 4}, {0, 2, 5}, {0, 1, 2, 6} and
       {0, 1, 2, 7}, segments 0, 1 and 2 erased, segment 0 inactive. The
       labels of an inactive variable reach its inactive array entry both
       directly and through its vector e0 and cancel, so an error in segment
       6 matches segment 7 alone, 7 is erased, and sources 0 to 2 are
       committed wrong.
     - high
     - Every variable's labels go into the label RAM, the inactive array
       starts cleared, and each variable with a non-zero vector, inactive
       ones included, adds its accumulator once (unit specification section
       8.9).
     - check_ee2 (the case in a (32, 16) code: errors in the two parities of
       the equal columns, and in the third column of the other residual
       row, end ERRORS_DETECTED, and an error elsewhere is located), and
       ``test-model`` (the eight-segment case against the model's explicit
       H').
   * - EE3
     - RS (255, 223) with 30 erasures leaves two residual checks. Two wrong
       segments give a syndrome proportional to one third column in about
       87 % of cases, which is erased, and 31 segments are committed wrong.
     - high
     - RS location runs only with at least three residual checks. With two
       or fewer a failing check ends ERRORS_DETECTED without location
       (interface specification sections 10.3 and 10.4).
     - ``test-gfinv`` (location at s = 3, 22 and 32), rscheck_ee3 (the case
       with e = 30: two wrong segments whose syndrome matches one third
       column, ERRORS_DETECTED), rscheck_detect, rscheck_two_same_byte,
       rscheck_two_bytes, rscheck_parity_only, rscheck_one, rscheck_stats.
   * - EE4
     - With trailers, segment 9 has a CRC-detectable error and segment 7 an
       undetected one, both in stripe 0 of four. An attempt that ends at
       stripe 0 reads no trailer, so location sees both errors, finds no
       column and ends ERRORS_DETECTED.
     - medium
     - With trailers, the attempt issues no further store or test after a
       failing stripe but still makes the first reads of the remaining
       stripes, so every trailer is compared, and location runs only when no
       CRC failed (interface specification sections 10.2 and 10.3).
     - check_ee4 (retry limit 2: COMPLETE with 9 erased and 7 located;
       retry limit 0: CRC_ERROR, with every trailer read), rscheck_ee4.
   * - EE5
     - The team code loses parity segment 1,500 and source 7 arrives wrong.
       Without RESTORE_PARITY the job has no data phase and completes with
       nothing located.
     - medium
     - In CHECK mode the data phase runs whenever a residual check exists:
       with no erasures, after a parity-only loss and when nothing is
       determined (interface specification section 10.2).
     - check_no_erasures, check_parity_only and check_nothing_determined,
       rscheck_no_erasures, rscheck_parity_only. An RS job on an MDS table
       that has a residual check determines every erased segment, so the
       third case has no RS test.
   * - EE6
     - The check sums of the team code at erasure probability 0.40 cost about
       80,000 cycles, 30 % of the decode, and a block with no erasures about
       400,000 cycles.
     - low
     - Estimates corrected in the plan. The requirements set no target for
       CHECK decoding, so the figures are measured and reported.
     - ``make top-check-cycles`` (``doc/verification.rst`` section 5.1):
       419,503 cycles with CHECK against 329,920 without (89,583 more, 27 %),
       438,830 cycles with no erasures, 713,272 with one located error.

The unit specification of CHECK decoding was then reviewed in the same way,
by a reviewer who read the requirements, the plan and the specification but
no RTL, and who worked the residual classification and the location replay
through random small codes as well as the cases below. The faults it found
are listed in the table below, with the same columns.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - CR1
     - No erasures, no trailers, retry limit 1. Segment 0 is in checks c0
       and c4 only, segment 1 in c0 only, and more than 20 fetches lie
       between the tests of c0 and c4. The test of c0 fails while c4 is not
       yet issued, the program ends, the target holds λ(c0) alone, and the
       right segment 1 is located and erased.
     - high
     - ``pen_sched`` completes the stripe it is issuing, through its last
       test, before it ends the program or turns to first reads only (unit
       specification section 12.7).
     - check_one_peel, check_one_inact, check_one_stripe and
       check_ee4 locate the segment that the model locates. How far apart
       their failing tests are was not measured, so no test is known to
       place them more than 20 fetches apart.
   * - CR2
     - EE4 with retry limit 2. The flag of a failed test is still high when
       the next attempt's data phase starts, so that attempt makes no store
       and no test, nothing fails, and its commit copies scratch slots of
       the earlier attempt.
     - high
     - ``pen_xeng`` clears the flag and its stripe in the cycle of
       ``o_done`` (unit specification section 13.5).
     - ``test-xeng`` (test_check_flag_cleared), check_ee4.
   * - CR3
     - Under ``cap_inact`` the residual count is not m minus the kept
       entries, because checks of the inactive variables are excluded too
       (184 against 8 for one pattern of ``inact_cap_448_256``).
     - low
     - The count is defined by the residual rule (interface specification
       section 10.1).
     - check_cap_inact, ``test-model``.
   * - CR4
     - Checks {1, 2, 3} and {1, 2, 4} with segments 1 and 2 erased: nothing
       is determined, but the residual check reads the record entry of
       segment 2 from its home, so pass 1 is not empty.
     - low
     - Wording of unit specification sections 5.3 and 12.7.
     - check_nothing_determined.

5 Review of type-II hybrid ARQ
==============================

The plan for type-II hybrid ARQ (the KEEP flag, RESUME, the state image and
its generation word) was reviewed the same way, by a reviewer who had no part
in it and read the requirements and the whole plan, and who worked its cases
against the released specification. The cases HQ1 to HQ7 are faults of the
plan, and HQ8 to HQ18 faults of the specification written from it. All are
listed in the table below. The last column names the tests that cover each
case, which are top-level tests of ``test-top`` against the model unless a
row says otherwise, and states what is not covered.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - HQ1
     - A RESUME with TRAILERS and retry limit 1 gets arrivals u1 and u2, and
       u2 alone determines v. Attempt 1 stores the final value of v over the
       slot that state-in names for v. The trailer of u1 fails, attempt 2
       starts again from state-in, reads that slot as the partial value of v
       and commits a wrong v with a valid trailer. An ABORT and a second
       posting of the RESUME do the same.
     - high
     - Every open variable owns two work slots, and its partial value moves
       to the other one whenever it changes. A RESUME writes only the slots
       that state-in does not name and temporaries above them, and its
       commit walks the touched list, in which newly determined variables are
       flagged (interface specification sections 11.6 and 11.9, unit
       specification sections 8.11 and 12.9).
     - harq_crc_retry (the case in the (64, 32) IRA code with retry limit 1,
       then a CRC_ERROR at limit 0 and the same RESUME posted again),
       harq_abort_restore, harq_abort_data and harq_abort_save (an ABORT
       while state-in loads, in the data phase and while the image is
       written, each followed by the same RESUME posted again).
   * - HQ2
     - A DECODE writes image A, RESUME R1 writes B from A, and R2 (B to A)
       and R3 (A to B) are posted back to back. R2 fails before its image is
       written, so A still holds the DECODE's image with a valid CRC. R3
       resumes from it, loses the arrivals of R1 and overwrites slots that B
       names.
     - high
     - Each image carries a generation, 1 for a DECODE and one more for each
       RESUME. The generation word in scratch slot 0 holds the generation and
       CRC of the live image and is written last, after the write responses
       of the image. A RESUME whose image does not match the word ends with
       BAD_STATE (interface specification sections 11.6 to 11.8).
     - harq_r2_r3 (the sequence, R2 failed with too few scratch slots, R3
       ending BAD_STATE with every bitmap bit set), harq_reset_header_word
       (a reset with the header written and the generation word held back,
       after which a RESUME from state-out ends BAD_STATE and one from
       state-in completes).
   * - HQ3
     - Resuming from p_v and the whole transform costs about 7,200
       operations a stripe for the team code near erasure probability 0.47
       with eight parity arrivals, against 7,500 for a DECODE of the union,
       and up to 1.8 times a DECODE near 0.50.
     - high
     - The image keeps the partial value q_v with every free column at zero,
       and r_v reduced to the free columns. ``pen_dense`` starts empty, and
       each open variable costs at most one term per new pivot, about 3,000
       operations a stripe in the first case (unit specification section
       12.9), corrected to about 3,700 by HQ18.
     - ``make top-harq-cycles`` (harq_cycles_team and harq_cycles_union,
       a RESUME and a DECODE of the same union on the team code).
   * - HQ4
     - The image CRC does not cover the partial values kept in scratch for
       hours, so an upset there gives wrong segments with valid trailers.
     - low
     - None. Scratch slots carry no trailer, as within a job, and rely on the
       memory's own protection. Interface specification section 11.9 states
       the limit.
     - harq_q_flip (a bit flipped in both work slots of a kept partial
       value, and the segment written by the next RESUME wrong in exactly
       that bit with a valid trailer, every other one right).
   * - HQ5
     - n = 8,192. A DECODE of 5,000 erased segments sets CAP_ERASURES,
       writes 1,200 sources and keeps an ERASURES image of 3,800. A RESUME
       with 50 arrivals decodes 3,750 with inactivation, while a model that
       decodes the union of received segments (4,950 erased) predicts the
       iterative result.
     - low
     - The model decodes the invalid set of the image less the arrivals, so
       segments written by earlier jobs count as received (interface
       specification section 11.3).
     - harq_erasures_chain (4,150 erased segments of the (4,400, 200) code,
       T = 16, CAP_ERASURES and an ERASURES image, then 120 arrivals that
       bring the RESUME below 4,096).
   * - HQ6
     - The image comes from a DECODE with KEEP, and the last RESUME of a
       chain runs without KEEP, so a check of every flag ends it with
       BAD_STATE.
     - low
     - Only the profile slot, T, stride, block base, scratch base, TRAILERS
       and RESTORE_PARITY are compared (interface specification sections
       11.1 and 11.7).
     - harq_last_no_keep (a chain whose last RESUME has neither KEEP nor
       IRQ and another retry limit).
   * - HQ7
     - The cost given for an RS RESUME counts only the 32 × 32 inversion,
       although a RESUME from an ERASURES image reads every received segment
       again, about 122,000 cycles for RS (255, 223) with 1 KiB segments.
     - low
     - The specification states that a RESUME from an ERASURES image is a
       DECODE of its erased set and reads every segment such a DECODE
       reads, so KEEP on RS gives only the uniform software model
       (interface specification section 11.3).
     - harq_rs_chain (an RS (255, 223) chain with T = 64, 40 erased
       segments and two RESUMEs, its cycles written to the log), and
       harq_cycles_rs of ``make top-harq-cycles``.
   * - HQ8
     - The chain of HQ5 carried one step on, with TRAILERS. A RESUME with
       KEEP from the ERASURES image runs as a DECODE of X, inactivates 20
       variables at rank 15 and keeps an ELIM image of 300 open variables,
       five of them free inactive variables. Its partial values lie in work
       slot ``ordinal``, but the image write took each slot choice from
       ``rec_index``, which after a DECODE-style structure phase holds a
       record index, and ANDed the free columns with a register that an
       ERASURES load never writes. The next RESUME reads its partial values
       from the wrong work slots and writes wrong segments with valid
       trailers, and the header's free columns and the record's rank are
       wrong.
     - high
     - The image write chooses its slot and free-column rules by the kind
       of state-in, carried as ``source`` in ``state_save_cmd_t``, and never
       by the opcode. A DECODE and a RESUME from an ERASURES image write
       ``QSLOT_A`` with ``ordinal`` (``QSLOT_NONE`` for a free inactive
       variable) and ``o_free`` alone (unit specification sections 5.7 and
       14.3).
     - harq_erasures_chain, in part: its RESUME from the ERASURES image
       keeps an ELIM image when it stays within 128 inactivations, and the
       next RESUME has an open arrival, without TRAILERS. The directed case
       with free inactive variables is not run.
   * - HQ9
     - With TRAILERS and retry limit 0, a DECODE with KEEP leaves image S1
       (generation 1) and q_v in work slot 5. RESUME R1 from S1 fails on a
       body write of S2. A DECODE with KEEP of the same block, scratch base
       and state-out S2 stores its own values over work slot 5 and then
       ends with CRC_ERROR on the last stripe, before any image or
       generation word. R1 posted again passes every check of state-in,
       because the word still names S1, and writes wrong segments with
       valid trailers. An ABORT or a reset in that DECODE's data phase
       leaves the same state.
     - high
     - A DECODE with KEEP writes the generation word as zeros, and waits for
       its response, before it reads its erasure bitmap, so before its
       first scratch write. No image has generation 0, because a RESUME's
       increment skips it. A DECODE with KEEP on the scratch base of a
       chain therefore drops the chain, and any other job must not be given
       the areas of a live chain (interface specification sections 11.1,
       11.5, 11.7 to 11.9, unit specification sections 5.7 and 14).
     - Not covered by a top-level test.
   * - HQ10
     - Stride 1,040 and E = 600. A RESUME with KEEP from the ELIM image
       whose arrivals are all invalid but not open has p = 0 and no data
       phase, gives 1 scratch slot and puts state-out at
       ``scratch_base + 1,040``. No checked pair overlaps, and the image of
       about 800 beats is written over work slots 0 to 12, the A slots of
       ordinals 0 to 12. The next RESUME reads those values and writes wrong
       segments with valid trailers. An unrecovered bitmap placed on held
       slots does the same, because that pair was never checked.
     - low
     - A RESUME from an ELIM image with open segments needs at least 1 + 2E
       slots with or without a data phase, so the scratch area of the
       descriptor covers every slot the chain holds. With fewer it ends with
       BAD_DESCRIPTOR after its first state load and before any write,
       without a bitmap, because its bitmap could lie on a held slot. The
       dispatch checks add the scratch area against the block and both
       bitmaps for jobs with KEEP and RESUMEs (interface specification
       sections 5, 7.3 and 11.6, unit specification section 5.7).
     - harq_bad_descriptor, in part (a RESUME with fewer than 1 + 2E
       slots, and one whose scratch area reaches its unrecovered bitmap,
       each BAD_DESCRIPTOR with no write). The case with 1 slot and
       state-out on work slot 0 is not run.
   * - HQ11
     - Free column f0 and open arrivals u3 and u7, both with vector e_f0,
       without TRAILERS. X excludes every used arrival, so the rule that an
       arrival adds a pivot unless the segments outside X determine it
       gives no pivot, no read and no data phase, where u3 should add the
       pivot and be read and u7 should not.
     - low
     - An arrival adds a pivot when the segments outside the invalid set of
       state-in and the used open arrivals of lower index do not determine
       it (interface specification section 11.3).
     - Not covered by a top-level test.
   * - HQ12
     - A DECODE with KEEP and without RESTORE_PARITY sets CAP_INACT after
       peeling parity segment 1,500, which is then invalid but not open. An
       ERASURES RESUME with TRAILERS and retry limit 0 gets segment 1,500
       back with a corrupted payload. The arrival table said it is never
       read, so COMPLETE, while the RESUME runs as a DECODE that reads it
       with its trailer and ends CRC_ERROR.
     - low
     - Only a RESUME from an ELIM image leaves such an arrival unread. From
       an ERASURES image it is a received segment, read and checked
       wherever the DECODE reads it (interface specification section 11.3).
     - Not covered by a top-level test.
   * - HQ13
     - TRAILERS, retry limit 1, open arrivals u1 and u2 with the same vector.
       u2 fails its CRC in attempt 0, stays in X, and in attempt 1 the row
       of u1 determines it. The sweep counts it as newly determined, while
       the record field excluded every arrival.
     - low
     - Newly determined counts the open set of state-in less the arrivals
       used, so a failed arrival that becomes determined counts (interface
       specification section 11.4, unit specification section 8.11).
     - Not covered by a directed test. The record of every RESUME in the
       top-level tests is compared with the model, newly determined
       included.
   * - HQ14
     - A DECODE with KEEP inactivates w0, w1 and w2, and one leftover row on
       columns 0 and 1 gives pivot column 0. Columns 1 and 2 are free, and
       column 0 is a pivot that is not determined. The header field read
       "inactive columns not yet determined" (3), while the image write
       counts the non-pivot columns (2), so the rank of a following RESUME
       with p = 0 was 0 or 1 by reading.
     - low
     - The free columns of the header are the inactive columns that are not
       pivot columns (interface specification section 11.5, unit
       specification section 14.3).
     - ``test-model``, and in part every top-level test of the feature,
       which compares the free columns of each image header and the rank of
       each RESUME record with the model. The directed case is not run.
   * - HQ15
     - Three rules stated for DECODE and ENCODE only. A binary DECODE with
       KEEP that lost only parity segments, two of them undetermined, given
       1 slot, was COMPLETE without a data phase by sections 6.2 and 7.3 and
       SCRATCH_TOO_SMALL by section 11.6. The bitmap and completion rules of
       an ABORT named no RESUME. A failure of the state load that follows a
       CRC_ERROR gave BUS_ERROR or BAD_STATE in the unit specification and
       CRC_ERROR in the interface.
     - low
     - Sections 6.2, 7.2, 7.3 and 9 of the interface specification state
       the KEEP and RESUME cases. The failed load after a CRC_ERROR keeps
       CRC_ERROR, with all k bitmap bits set because the erasure set is
       lost (interface specification section 11.7, unit specification
       section 5.7).
     - harq_abort_data and harq_abort_save, in part (the bitmap and record
       of a RESUME aborted in its data phase, and of one aborted while it
       writes its image). The parity-only case and a failed load after
       CRC_ERROR are not run.
   * - HQ16
     - A RESUME without KEEP leaves the state-out field at 0, and the block
       lies at 0x0 to 0x80000. The overlap rule named state-out for every
       RESUME, so one reading ends the job with BAD_DESCRIPTOR and the other
       runs it.
     - low
     - State-out takes part in the overlap checks only with KEEP, as in the
       alignment check (interface specification section 5).
     - harq_bad_descriptor, in part (a RESUME without KEEP whose state-out
       field lies over state-in, which runs). The case with state-out over
       the block is not run.
   * - HQ17
     - The RESUME program took a term formed fewer than 64 items earlier
       from its symbol slot, but did not number the items. Under TRAILERS an
       arrival entry without a source forms nothing, and a newly determined
       variable that is not written is skipped. If the walk that forms a
       column value counts such entries and the walk that uses it does not,
       a touched sum takes another value's symbol slot and a wrong segment
       is written.
     - low
     - Items are the arrival entries with a source, then the columns, then
       the touched entries that are not skipped, and item x uses symbol
       slot x mod 64 (unit specification section 12.9).
     - ``test-sched`` (RESUME programs with more than 64 items, arrival
       entries without a source and skipped entries, each SLOT and FETCH
       checked against the numbering). No top-level test uses column values
       more than 64 items after they are formed.
   * - HQ18
     - The budgets were low. The team code near erasure probability 0.47
       with eight arrivals touches all 609 open variables, each at a FETCH,
       about four column terms and a STORE, so about 3,700 operations a
       stripe against the 3,000 given. The ELIM structure phase cleared the
       failed-segment store in a walk of its own, about 3n or 6,200 cycles
       against the 4,500 given.
     - low
     - Estimates corrected to about 3,700 operations a stripe (3,400 with
       seven arrivals). Every variable state write of the state load now
       also clears the failed-segment word of its segment, so the phase
       needs no walk of its own and takes about 2n + 200 cycles, near 4,300
       (unit specification sections 8.11 and 12.9). The figure of 7,500 for
       a DECODE of the union is the plan's estimate and was not recomputed.
     - ``make top-harq-cycles`` (harq_cycles_team and harq_cycles_union).

6 Review of the continuous-integration and margin changes
==========================================================

The changes that sized the CI run, widened the timing margins and added the
JOB_STATUS register were reviewed against the specification by a reviewer
who had no part in them. The two faults that the review could show are
listed in the table below, with the tests that cover them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - CM1
     - An RS profile whose systematic table has a singular 2 × 2 minor, and
       a DECODE with KEEP that erases those two source columns with
       n − k ≥ 2. The inversion leaves a column without a pivot, so both
       segments stay unwritten and are listed in the bitmap, but the image
       marks them valid because the erased count is at most n − k. A later
       RESUME then takes the unwritten segments as received.
     - high
     - The erased segments of an RS job are determined together, exactly
       when the last attempt ran the inversion and it found every pivot. A
       job that runs no inversion keeps its whole erased set open and
       invalid (interface specification section 11.2, unit specification
       section 14.3). The reference model follows the same rule, checked
       with galois on tables with singular minors and dependent columns.
     - rs_keep_singular_minor, rs_keep_dependent_columns,
       rs_keep_no_inversion, each run against a copy of the RTL that keeps
       the count rule, on which all three fail (``doc/verification.rst``
       section 14.4), and ``make test-state``.
   * - CM2
     - A copy of the RTL without the halt branch of the scratch check passes
       ``halt_scratch_check``, because the specification let a halted job
       run its data phase and the test only searched for the last release
       without a segment read.
     - low
     - The interface specification (section 8) now places the halt in the
       first cycle in which STATUS.RING_ERROR reads as set: the job finishes
       the phase that JOB_STATUS shows and starts no other, so a job in
       SCRATCH issues no request of its data phase.
     - halt_scratch_check, which places the halt in the SCRATCH cycle by
       JOB_STATUS and STATUS reads and fails on the copy without the branch
       (``doc/verification.rst`` section 13.3, bug 7).
