// ============================================================================
// pen_jobq_exec.sv : phase sequencer of the running coding job
// ============================================================================

module pen_jobq_exec
  import pen_pkg::*;
  import pen_jobq_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  desc_t                  i_desc,
    input  logic       [SEQ_W-1:0] i_seq,
    input  prof_info_t             i_prof,
    input  logic                   i_halt,
    input  logic                   i_stop,
    input  outcome_e               i_stop_outcome,
    output logic                   o_stoppable,
    output logic                   o_abort,
    output logic                   o_busy,
    output logic                   o_done,
    output outcome_e               o_outcome,
    output cres_t                  o_res,
    output job_t                   o_job,
    output job_phase_e             o_phase,
    output logic                   o_peel_start,
    output logic                   o_peel_locate,
    input  logic                   i_peel_done,
    input  peel_sum_t              i_peel_sum,
    input  loc_res_t               i_peel_loc,
    output logic                   o_gfinv_start,
    output logic                   o_gfinv_locate,
    input  logic                   i_gfinv_done,
    input  gfinv_res_t             i_gfinv_res,
    input  loc_res_t               i_gfinv_loc,
    output logic                   o_sched_start,
    output phase_e                 o_sched_phase,
    output logic                   o_sched_failed,
    output logic                   o_sched_unknown,
    input  logic                   i_sched_done,
    input  sched_res_t             i_sched_res
);

  // verilog_format: off
  localparam int unsigned        COUNT_W   = 16;
  localparam int unsigned        SUM_W     = COUNT_W + 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  // verilog_format: on

  exec_state_e             state_r;
  exec_state_e             state_nxt;
  job_t                    job_r;
  job_t                    job_nxt;
  outcome_e                outcome_r;
  outcome_e                outcome_nxt;
  cres_t                   res_r;
  cres_t                   res_nxt;
  logic                    failed_r;
  logic                    failed_nxt;
  logic                    unknown_r;
  logic                    unknown_nxt;
  logic        [CNT_W-1:0] erased_r;
  logic        [CNT_W-1:0] erased_nxt;
  logic                    peel_start_r;
  logic                    peel_start_nxt;
  logic                    peel_locate_r;
  logic                    peel_locate_nxt;
  logic                    gfinv_start_r;
  logic                    gfinv_start_nxt;
  logic                    gfinv_locate_r;
  logic                    gfinv_locate_nxt;
  logic                    sched_start_r;
  logic                    sched_start_nxt;
  phase_e                  sched_phase_r;
  phase_e                  sched_phase_nxt;
  logic                    done_r;
  logic                    done_nxt;
  logic                    stop_r;
  logic                    stop_nxt;
  outcome_e                stop_cause_r;
  outcome_e                stop_cause_nxt;

  // ==========================================================================
  // Phase sequence
  // ==========================================================================

  logic                    binary;
  logic                    parity_only;
  logic                    check_data;
  logic                    check_failed;
  logic                    check_small;
  logic                    loc_done;
  loc_res_t                loc;
  logic        [SUM_W-1:0] scratch_need;
  logic        [SUM_W-1:0] crc_sum;
  logic                    bitmap_go;

  assign binary = (job_r.kind != KIND_RS);

  // A DECODE that requests no erased segment has no data phase
  assign parity_only = (job_r.opcode == OPC_DECODE) && !job_r.flags.restore_parity
                       && (i_peel_sum.erased_source == '0);

  // A CHECK job with residual checks runs its data phase to test them
  assign check_data = binary && job_r.flags.check && (i_peel_sum.residual != '0);

  // RS needs one slot an erased segment with trailers or CHECK, else none
  always_comb begin
    if (binary) begin
      scratch_need = SUM_W'(erased_r) + SUM_W'(res_r.rank);
    end else if (job_r.flags.trailers || job_r.flags.check) begin
      scratch_need = SUM_W'(erased_r);
    end else begin
      scratch_need = '0;
    end
  end

  assign crc_sum = SUM_W'(res_r.crc_failures) + SUM_W'(i_sched_res.crc_failures);

  assign check_failed = job_r.flags.check && i_sched_res.check_error;

  // Two RS residual checks or fewer can detect an error but never locate it
  assign check_small = !binary && (res_r.residual <= CNT_W'(2));

  // Location result of the running unit
  assign loc_done = binary ? i_peel_done : i_gfinv_done;
  assign loc = binary ? i_peel_loc : i_gfinv_loc;

  // Stop from outside (ABORT or a profile word lost to the scrubber)
  logic     stopping;
  outcome_e stopping_outcome;
  outcome_e halt_outcome;

  assign stopping = stop_r || i_stop;
  assign stopping_outcome = stop_r ? stop_cause_r : i_stop_outcome;

  // A job ended by the ring-error halt keeps the outcome of a stop it was given
  assign halt_outcome = stopping ? stopping_outcome : outcome_r;

  always_comb begin
    state_nxt        = state_r;
    job_nxt          = job_r;
    outcome_nxt      = outcome_r;
    res_nxt          = res_r;
    failed_nxt       = failed_r;
    unknown_nxt      = unknown_r;
    erased_nxt       = erased_r;
    peel_start_nxt   = 1'b0;
    peel_locate_nxt  = 1'b0;
    gfinv_start_nxt  = 1'b0;
    gfinv_locate_nxt = 1'b0;
    sched_start_nxt  = 1'b0;
    sched_phase_nxt  = sched_phase_r;
    done_nxt         = 1'b0;
    stop_nxt         = stopping;
    stop_cause_nxt   = stopping_outcome;
    bitmap_go        = 1'b0;

    unique case (state_r)
      EX_IDLE: begin
        if (i_start) begin
          job_nxt.seq           = i_seq;
          job_nxt.opcode        = opcode_e'(i_desc.opcode);
          job_nxt.profile       = i_desc.profile;
          job_nxt.flags         = i_desc.flags;
          job_nxt.retry_limit   = i_desc.retry_limit;
          job_nxt.attempt       = '0;
          job_nxt.crc_erase     = 1'b0;
          job_nxt.seg_size      = i_desc.seg_size;
          job_nxt.stride        = i_desc.stride;
          job_nxt.block_base    = i_desc.block_base;
          job_nxt.erasure_addr  = i_desc.erasure_addr;
          job_nxt.unrec_addr    = i_desc.unrec_addr;
          job_nxt.scratch_base  = i_desc.scratch_base;
          job_nxt.scratch_slots = i_desc.scratch_slots;
          job_nxt.kind          = i_prof.kind;
          job_nxt.n             = i_prof.n;
          job_nxt.k             = i_prof.k;
          job_nxt.m             = i_prof.m;
          outcome_nxt           = OUT_COMPLETE;
          res_nxt               = '0;
          res_nxt.attempts      = 8'd1;
          failed_nxt            = 1'b0;
          unknown_nxt           = 1'b0;
          stop_nxt              = 1'b0;
          peel_start_nxt        = 1'b1;
          state_nxt             = EX_PEEL;
        end
      end

      // structure phase
      EX_PEEL: begin
        if (i_peel_done) begin
          erased_nxt            = i_peel_sum.erased;
          res_nxt.cap_erasures  = i_peel_sum.cap_erasures;
          res_nxt.cap_inact     = i_peel_sum.cap_inact;
          res_nxt.inactivations = binary ? i_peel_sum.inactivations : '0;
          res_nxt.rank          = binary ? i_peel_sum.rank : '0;
          res_nxt.residual      = check_data ? i_peel_sum.residual : '0;
          if (i_halt) begin
            outcome_nxt = halt_outcome;
            done_nxt    = 1'b1;
            state_nxt   = EX_IDLE;
          end else if (stopping || i_peel_sum.bus_error || i_peel_sum.ecc_error) begin
            if (stopping) begin
              outcome_nxt = stopping_outcome;
            end else begin
              outcome_nxt = i_peel_sum.bus_error ? OUT_BUS_ERROR : OUT_ECC_ERROR;
            end
            res_nxt.inactivations = '0;
            res_nxt.rank          = '0;
            res_nxt.residual      = '0;
            failed_nxt            = 1'b1;
            unknown_nxt           = 1'b1;
            bitmap_go             = 1'b1;
          end else if (!binary && job_r.flags.check) begin
            // An RS CHECK job always inverts, because that finds its residual checks
            gfinv_start_nxt = 1'b1;
            state_nxt       = EX_GFINV;
          end else if (check_data) begin
            state_nxt = EX_CHECK;
          end else if ((i_peel_sum.erased == '0) || parity_only) begin
            // An RS job skips the inversion too
            bitmap_go = 1'b1;
          end else if (!binary) begin
            gfinv_start_nxt = 1'b1;
            state_nxt       = EX_GFINV;
          end else if (i_peel_sum.resolved == '0) begin
            // Nothing determined, so the data and commit phases have no work
            bitmap_go = 1'b1;
          end else begin
            state_nxt = EX_CHECK;
          end
        end
      end

      // RS inversion, the second step of an RS structure phase
      EX_GFINV: begin
        if (i_gfinv_done) begin
          res_nxt.residual = job_r.flags.check ? CNT_W'(i_gfinv_res.residual) : '0;
          if (i_halt) begin
            outcome_nxt = halt_outcome;
            done_nxt    = 1'b1;
            state_nxt   = EX_IDLE;
          end else if (stopping || i_gfinv_res.ecc_error) begin
            outcome_nxt = stopping ? stopping_outcome : OUT_ECC_ERROR;
            failed_nxt  = 1'b1;
            unknown_nxt = 1'b1;
            bitmap_go   = 1'b1;
          end else if (!i_gfinv_res.ok) begin
            bitmap_go = 1'b1;
          end else if (job_r.flags.check && (i_gfinv_res.residual == '0)
                       && ((erased_r == '0) || parity_only)) begin
            // Nothing to check and nothing requested
            bitmap_go = 1'b1;
          end else begin
            state_nxt = EX_CHECK;
          end
        end
      end

      // scratch check
      EX_CHECK: begin
        if (i_halt) begin
          outcome_nxt = halt_outcome;
          done_nxt    = 1'b1;
          state_nxt   = EX_IDLE;
        end else if (stopping) begin
          outcome_nxt = stopping_outcome;
          failed_nxt  = 1'b1;
          bitmap_go   = 1'b1;
        end else if (scratch_need > SUM_W'(job_r.scratch_slots)) begin
          outcome_nxt = OUT_SCRATCH_SMALL;
          failed_nxt  = 1'b1;
          bitmap_go   = 1'b1;
        end else begin
          sched_start_nxt = 1'b1;
          sched_phase_nxt = PH_DATA;
          state_nxt       = EX_DATA;
        end
      end

      EX_DATA: begin
        if (i_sched_done) begin
          res_nxt.crc_failures = crc_sum[COUNT_W] ? COUNT_MAX : crc_sum[COUNT_W-1:0];
          if (i_halt) begin
            outcome_nxt = halt_outcome;
            done_nxt    = 1'b1;
            state_nxt   = EX_IDLE;
          end else if (stopping) begin
            outcome_nxt = stopping_outcome;
            failed_nxt  = 1'b1;
            bitmap_go   = 1'b1;
          end else if (i_sched_res.bus_error || i_sched_res.ecc_error) begin
            outcome_nxt = i_sched_res.bus_error ? OUT_BUS_ERROR : OUT_ECC_ERROR;
            failed_nxt  = 1'b1;
            bitmap_go   = 1'b1;
          end else if (i_sched_res.crc_error && (job_r.attempt == job_r.retry_limit)) begin
            // One more structure phase marks the failed segments erased, so
            // that the bitmap phase lists them. It is not an attempt.
            outcome_nxt       = OUT_CRC_ERROR;
            failed_nxt        = 1'b1;
            job_nxt.crc_erase = 1'b1;
            peel_start_nxt    = 1'b1;
            state_nxt         = EX_MARK;
          end else if (i_sched_res.crc_error) begin
            // Re-decode from the structure phase with the failed segments erased
            job_nxt.attempt   = job_r.attempt + 1'b1;
            job_nxt.crc_erase = 1'b1;
            res_nxt.attempts  = res_r.attempts + 1'b1;
            peel_start_nxt    = 1'b1;
            state_nxt         = EX_PEEL;
          end else if (check_failed && ((job_r.attempt == job_r.retry_limit) || check_small)) begin
            // A residual check failed and every CRC passed
            outcome_nxt = OUT_ERRORS_DET;
            failed_nxt  = 1'b1;
            bitmap_go   = 1'b1;
          end else if (check_failed) begin
            peel_locate_nxt  = binary;
            gfinv_locate_nxt = !binary;
            state_nxt        = EX_LOCATE;
          end else if (job_r.flags.trailers || job_r.flags.check) begin
            sched_start_nxt = 1'b1;
            sched_phase_nxt = PH_COMMIT;
            state_nxt       = EX_COMMIT;
          end else begin
            bitmap_go = 1'b1;
          end
        end
      end

      // failed segments marked for the bitmap
      EX_MARK: begin
        if (i_peel_done) begin
          if (i_halt) begin
            outcome_nxt = halt_outcome;
            done_nxt    = 1'b1;
            state_nxt   = EX_IDLE;
          end else begin
            bitmap_go = 1'b1;
            if (stopping) begin
              outcome_nxt = stopping_outcome;
              unknown_nxt = 1'b1;
            end else if (i_peel_sum.bus_error || i_peel_sum.ecc_error) begin
              outcome_nxt = i_peel_sum.bus_error ? OUT_BUS_ERROR : OUT_ECC_ERROR;
              unknown_nxt = 1'b1;
            end
          end
        end
      end

      // location of one wrong received segment
      EX_LOCATE: begin
        if (loc_done) begin
          if (i_halt) begin
            outcome_nxt = halt_outcome;
            done_nxt    = 1'b1;
            state_nxt   = EX_IDLE;
          end else if (stopping || loc.ecc_error || (loc.match != LOC_ONE)) begin
            if (stopping) begin
              outcome_nxt = stopping_outcome;
            end else begin
              outcome_nxt = loc.ecc_error ? OUT_ECC_ERROR : OUT_ERRORS_DET;
            end
            failed_nxt = 1'b1;
            bitmap_go  = 1'b1;
          end else begin
            // The segment is marked failed, so the next attempt erases it
            res_nxt.located      = res_r.located + 1'b1;
            res_nxt.last_located = loc.seg;
            job_nxt.attempt      = job_r.attempt + 1'b1;
            job_nxt.crc_erase    = 1'b1;
            res_nxt.attempts     = res_r.attempts + 1'b1;
            peel_start_nxt       = 1'b1;
            state_nxt            = EX_PEEL;
          end
        end
      end

      EX_COMMIT: begin
        if (i_sched_done) begin
          if (i_halt) begin
            outcome_nxt = halt_outcome;
            done_nxt    = 1'b1;
            state_nxt   = EX_IDLE;
          end else begin
            bitmap_go = 1'b1;
            if (stopping) begin
              outcome_nxt = stopping_outcome;
              failed_nxt  = 1'b1;
            end else if (i_sched_res.bus_error || i_sched_res.ecc_error) begin
              outcome_nxt = i_sched_res.bus_error ? OUT_BUS_ERROR : OUT_ECC_ERROR;
              failed_nxt  = 1'b1;
            end
          end
        end
      end

      // Check pass of the bitmap. An unreadable variable state word fails the
      // job before any beat is written, so no beat is ever written twice.
      EX_BITMAP_CHECK: begin
        if (i_sched_done) begin
          if (i_sched_res.ecc_error) begin
            outcome_nxt = OUT_ECC_ERROR;
            failed_nxt  = 1'b1;
          end
          sched_start_nxt = 1'b1;
          sched_phase_nxt = PH_BITMAP;
          state_nxt       = EX_BITMAP;
        end
      end

      // bitmap writing pass and outcome
      EX_BITMAP: begin
        if (i_sched_done) begin
          res_nxt.unrecovered = i_sched_res.unrecovered;
          res_nxt.recovered   = i_sched_res.recovered;
          res_nxt.restored    = i_sched_res.restored;
          if (!failed_r) begin
            if (i_sched_res.bus_error) begin
              outcome_nxt = OUT_BUS_ERROR;
            end else if (i_sched_res.ecc_error) begin
              outcome_nxt = OUT_ECC_ERROR;
            end else if (i_sched_res.incomplete) begin
              outcome_nxt = OUT_PARTIAL;
            end else begin
              outcome_nxt = OUT_COMPLETE;
            end
          end
          if (failed_r || i_sched_res.bus_error || i_sched_res.ecc_error) begin
            res_nxt.recovered = '0;
            res_nxt.restored  = '0;
          end
          done_nxt  = 1'b1;
          state_nxt = EX_IDLE;
        end
      end

      default: state_nxt = EX_IDLE;
    endcase

    // A job that has not failed checks the variable state before writing
    if (bitmap_go) begin
      sched_start_nxt = 1'b1;
      if (failed_nxt) begin
        sched_phase_nxt = PH_BITMAP;
        state_nxt       = EX_BITMAP;
      end else begin
        sched_phase_nxt = PH_BITMAP_CHECK;
        state_nxt       = EX_BITMAP_CHECK;
      end
    end
  end

  // ==========================================================================
  // Flops
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= EX_IDLE;
      job_r          <= '0;
      outcome_r      <= OUT_COMPLETE;
      res_r          <= '0;
      failed_r       <= 1'b0;
      unknown_r      <= 1'b0;
      erased_r       <= '0;
      peel_start_r   <= 1'b0;
      peel_locate_r  <= 1'b0;
      gfinv_start_r  <= 1'b0;
      gfinv_locate_r <= 1'b0;
      sched_start_r  <= 1'b0;
      sched_phase_r  <= PH_DATA;
      done_r         <= 1'b0;
      stop_r         <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      job_r          <= job_nxt;
      outcome_r      <= outcome_nxt;
      res_r          <= res_nxt;
      failed_r       <= failed_nxt;
      unknown_r      <= unknown_nxt;
      erased_r       <= erased_nxt;
      peel_start_r   <= peel_start_nxt;
      peel_locate_r  <= peel_locate_nxt;
      gfinv_start_r  <= gfinv_start_nxt;
      gfinv_locate_r <= gfinv_locate_nxt;
      sched_start_r  <= sched_start_nxt;
      sched_phase_r  <= sched_phase_nxt;
      done_r         <= done_nxt;
      stop_r         <= stop_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    stop_cause_r <= stop_cause_nxt;
  end

  // Fields of other job kinds and counts that the record does not carry
  logic unused;
  assign unused = ^{i_desc.tag, i_desc.edge_base, i_desc.ptr_base, i_desc.target, i_prof.valid,
                    i_prof.edges, i_prof.edge_base, i_prof.ptr_base, i_peel_sum.rec_len, i_peel_sum.rec_first, i_peel_sum.stalled};

  // The bitmap phase is never stopped, because the data writes are over by then
  assign o_stoppable = (state_r != EX_IDLE) && (state_r != EX_BITMAP_CHECK) &&
      (state_r != EX_BITMAP);
  assign o_abort = stop_r && ((state_r == EX_PEEL) || (state_r == EX_MARK) ||
      (state_r == EX_GFINV) || (state_r == EX_DATA) || (state_r == EX_COMMIT) ||
      (state_r == EX_LOCATE));

  // Phase code of the state
  always_comb begin
    unique case (state_r)
      EX_PEEL:         o_phase = JP_STRUCTURE;
      EX_GFINV:        o_phase = JP_INVERSION;
      EX_CHECK:        o_phase = JP_SCRATCH;
      EX_DATA:         o_phase = JP_DATA;
      EX_LOCATE:       o_phase = JP_LOCATION;
      EX_MARK:         o_phase = JP_MARK;
      EX_COMMIT:       o_phase = JP_COMMIT;
      EX_BITMAP_CHECK: o_phase = JP_BITMAP_CHECK;
      EX_BITMAP:       o_phase = JP_BITMAP;
      default:         o_phase = JP_NONE;
    endcase
  end

  assign o_busy = (state_r != EX_IDLE);
  assign o_done = done_r;
  assign o_outcome = outcome_r;
  assign o_res = res_r;
  assign o_job = job_r;
  assign o_peel_start = peel_start_r;
  assign o_peel_locate = peel_locate_r;
  assign o_gfinv_start = gfinv_start_r;
  assign o_gfinv_locate = gfinv_locate_r;
  assign o_sched_start = sched_start_r;
  assign o_sched_phase = sched_phase_r;
  assign o_sched_failed = failed_r;
  assign o_sched_unknown = unknown_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // assertions and their helpers, never synthesized
  // verilator coverage_off
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == EX_IDLE);

  a_peel_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_peel_done |-> ((state_r == EX_PEEL) || (state_r == EX_MARK) || (state_r == EX_LOCATE)) &&
      !peel_start_r && !peel_locate_r);

  a_sched_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sched_done |-> ((state_r == EX_DATA) || (state_r == EX_COMMIT) ||
      (state_r == EX_BITMAP_CHECK) || (state_r == EX_BITMAP)) &&
      !sched_start_r);

  a_sched_phase_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_start_r |-> ((state_r == EX_DATA) && (sched_phase_r == PH_DATA)) ||
      ((state_r == EX_COMMIT) && (sched_phase_r == PH_COMMIT)) ||
      ((state_r == EX_BITMAP_CHECK) && (sched_phase_r == PH_BITMAP_CHECK)) ||
      ((state_r == EX_BITMAP) && (sched_phase_r == PH_BITMAP)));

  a_commit_trailers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == EX_COMMIT |-> job_r.flags.trailers || job_r.flags.check);

  a_mark_after_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == EX_MARK |-> job_r.crc_erase && failed_r && (outcome_r == OUT_CRC_ERROR));

  a_attempt_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != EX_IDLE |-> job_r.attempt <= job_r.retry_limit);

  a_stop_when_stoppable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop |-> o_stoppable);

  a_no_abort_in_bitmap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_BITMAP) || (state_r == EX_BITMAP_CHECK) |-> !o_abort);

  a_check_pass_not_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == EX_BITMAP_CHECK |-> !failed_r && !unknown_r);

  // The writing pass runs once a job and only after its check pass, unless
  // the job had already failed
  a_one_writing_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == EX_BITMAP |=> (state_r == EX_BITMAP) || (state_r == EX_IDLE));

  a_writing_pass_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != EX_BITMAP) && (state_nxt == EX_BITMAP) |->
      failed_nxt || (state_r == EX_BITMAP_CHECK));

  a_parity_only_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_PEEL) && i_peel_done && parity_only && !check_data &&
      (binary || !job_r.flags.check) |->
      (state_nxt != EX_GFINV) && (state_nxt != EX_CHECK));

  a_gfinv_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_gfinv_done |-> ((state_r == EX_GFINV) || ((state_r == EX_LOCATE) && !binary)) &&
      !gfinv_start_r && !gfinv_locate_r);

  a_gfinv_rs_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == EX_GFINV |-> job_r.kind == KIND_RS);

  a_gfinv_locate_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gfinv_locate_r |-> (state_r == EX_LOCATE) && !binary && !gfinv_start_r ##1 !gfinv_locate_r);

  a_rs_locate_residual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_LOCATE) && !binary |-> res_r.residual >= CNT_W'(3));

  a_rs_check_inverts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_PEEL) && i_peel_done && !binary && job_r.flags.check && !i_halt && !stopping &&
      !i_peel_sum.bus_error && !i_peel_sum.ecc_error |-> gfinv_start_nxt);

  a_gfinv_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gfinv_start_r |=> !gfinv_start_r);

  a_peel_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peel_start_r |=> !peel_start_r);

  // CHECK jobs
  a_check_binary_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != EX_IDLE) && job_r.flags.check |-> job_r.opcode == OPC_DECODE);

  a_locate_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    peel_locate_r |-> (state_r == EX_LOCATE) && binary && !peel_start_r ##1 !peel_locate_r);

  a_locate_below_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == EX_LOCATE |-> job_r.flags.check && (job_r.attempt < job_r.retry_limit));

  a_no_commit_after_check_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_DATA) && i_sched_done && i_sched_res.check_error |-> state_nxt != EX_COMMIT);

  a_check_error_check_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_DATA) && i_sched_done |-> job_r.flags.check || !i_sched_res.check_error);

  a_located_below_attempts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != EX_IDLE |-> 8'(res_r.located) < res_r.attempts);

  a_check_fields_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != EX_IDLE) && !job_r.flags.check |-> (res_r.located == '0) &&
      (res_r.residual == '0));

  a_last_located_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    res_r.located == '0 |-> res_r.last_located == '0);

  a_check_residual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_PEEL) && i_peel_done && check_data && !i_halt && !stopping &&
      !i_peel_sum.bus_error && !i_peel_sum.ecc_error |-> state_nxt == EX_CHECK);

  // The extra structure phase after CRC_ERROR keeps the last attempt's counts
  a_mark_keeps_residual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == EX_MARK |-> res_nxt.residual == res_r.residual);

  a_sched_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sched_start_r |=> !sched_start_r);

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != EX_IDLE) && (state_nxt != EX_IDLE) |=>
      $stable(
      job_r.seq
  ) && $stable(
      job_r.block_base
  ) && $stable(
      job_r.kind
  ));
  // verilator coverage_on
`endif

endmodule
