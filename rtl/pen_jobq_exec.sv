// ============================================================================
// pen_jobq_exec.sv : phase sequencer of the running coding job
// ============================================================================

module pen_jobq_exec
  import pen_pkg::*;
  import pen_jobq_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  desc_t                         i_desc,
    input  logic            [  SEQ_W-1:0] i_seq,
    input  prof_info_t                    i_prof,
    input  logic                          i_halt,
    input  logic                          i_stop,
    input  outcome_e                      i_stop_outcome,
    output logic                          o_stoppable,
    output logic                          o_abort,
    output logic                          o_busy,
    output logic                          o_done,
    output outcome_e                      o_outcome,
    output cres_t                         o_res,
    output job_t                          o_job,
    output job_phase_e                    o_phase,
    output logic                          o_peel_start,
    output logic                          o_peel_locate,
    input  logic                          i_peel_done,
    input  peel_sum_t                     i_peel_sum,
    input  loc_res_t                      i_peel_loc,
    output logic                          o_gfinv_start,
    output logic                          o_gfinv_locate,
    input  logic                          i_gfinv_done,
    input  gfinv_res_t                    i_gfinv_res,
    input  loc_res_t                      i_gfinv_loc,
    output logic                          o_sched_start,
    output phase_e                        o_sched_phase,
    output logic                          o_sched_failed,
    output logic                          o_sched_unknown,
    input  logic                          i_sched_done,
    input  sched_res_t                    i_sched_res,
    output logic                          o_state_clear,
    output logic                          o_state_load,
    output logic                          o_state_save,
    output state_save_cmd_t               o_state_save_cmd,
    output logic            [IDENT_W-1:0] o_state_identity,
    input  logic                          i_state_done,
    input  state_res_t                    i_state_res,
    input  state_info_t                   i_state_info,
    input  resume_sum_t                   i_resume_sum
);

  // verilog_format: off
  localparam int unsigned        COUNT_W   = 16;
  localparam int unsigned        SUM_W     = COUNT_W + 1;
  localparam int unsigned        NEED_W    = COUNT_W + 2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  // verilog_format: on

  exec_state_e              state_r;
  exec_state_e              state_nxt;
  job_t                     job_r;
  job_t                     job_nxt;
  outcome_e                 outcome_r;
  outcome_e                 outcome_nxt;
  cres_t                    res_r;
  cres_t                    res_nxt;
  logic                     failed_r;
  logic                     failed_nxt;
  logic                     unknown_r;
  logic                     unknown_nxt;
  logic        [ CNT_W-1:0] erased_r;
  logic        [ CNT_W-1:0] erased_nxt;
  logic                     peel_start_r;
  logic                     peel_start_nxt;
  logic                     peel_locate_r;
  logic                     peel_locate_nxt;
  logic                     gfinv_start_r;
  logic                     gfinv_start_nxt;
  logic                     gfinv_locate_r;
  logic                     gfinv_locate_nxt;
  logic                     sched_start_r;
  logic                     sched_start_nxt;
  phase_e                   sched_phase_r;
  phase_e                   sched_phase_nxt;
  logic                     done_r;
  logic                     done_nxt;
  logic                     stop_r;
  logic                     stop_nxt;
  outcome_e                 stop_cause_r;
  outcome_e                 stop_cause_nxt;
  logic                     state_clear_nxt;
  logic                     state_load_nxt;
  logic                     state_save_nxt;
  logic                     mark_load_r;
  logic                     mark_load_nxt;

  // ==========================================================================
  // Phase sequence
  // ==========================================================================

  logic                     binary;
  logic                     resume;
  logic                     elim;
  logic                     open_data;
  logic                     chain_short;
  logic                     parity_only;
  logic                     check_data;
  logic                     check_failed;
  logic                     check_small;
  logic                     loc_done;
  loc_res_t                 loc;
  logic                     loc_one;
  logic        [NEED_W-1:0] scratch_need;
  logic        [ SUM_W-1:0] crc_sum;
  logic                     bitmap_go;
  logic                     structure_go;
  logic                     structure_mark;
  logic                     save_go;

  assign binary = (job_r.kind != KIND_RS);
  assign resume = (job_r.opcode == OPC_RESUME);

  // A DECODE that requests no erased segment has no data phase
  assign parity_only = ((job_r.opcode == OPC_DECODE) || resume) && !job_r.flags.restore_parity &&
      (i_peel_sum.erased_source == '0);

  // A CHECK job with residual checks runs its data phase to test them
  assign check_data = binary && job_r.flags.check && (i_peel_sum.residual != '0);

  // Slot counts and state image steps of KEEP and RESUME jobs
  pen_jobq_keep #(
      .NEED_W(NEED_W)
  ) u_keep (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_identity      (i_prof.identity),
      .i_job           (job_r),
      .i_erased        (erased_r),
      .i_res           (res_r),
      .i_peel_sum      (i_peel_sum),
      .i_state_info    (i_state_info),
      .i_loaded        ((state_r == EX_LOAD) && i_state_done),
      .i_clear_go      (state_clear_nxt),
      .i_load_go       (state_load_nxt),
      .i_save_go       (state_save_nxt),
      .o_elim          (elim),
      .o_open_data     (open_data),
      .o_chain_short   (chain_short),
      .o_scratch_need  (scratch_need),
      .o_state_clear   (o_state_clear),
      .o_state_load    (o_state_load),
      .o_state_save    (o_state_save),
      .o_state_save_cmd(o_state_save_cmd),
      .o_state_identity(o_state_identity)
  );

  assign crc_sum = SUM_W'(res_r.crc_failures) + SUM_W'(i_sched_res.crc_failures);

  assign check_failed = job_r.flags.check && i_sched_res.check_error;

  // Two RS residual checks or fewer can detect an error but never locate it
  assign check_small = !binary && (res_r.residual <= CNT_W'(2));

  // Location result of the running unit
  assign loc_done = binary ? i_peel_done : i_gfinv_done;
  assign loc = binary ? i_peel_loc : i_gfinv_loc;
  assign loc_one = (loc.match == LOC_ONE) && !loc.ecc_error;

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
    state_clear_nxt  = 1'b0;
    state_load_nxt   = 1'b0;
    state_save_nxt   = 1'b0;
    mark_load_nxt    = mark_load_r;
    bitmap_go        = 1'b0;
    structure_go     = 1'b0;
    structure_mark   = 1'b0;
    save_go          = 1'b0;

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
          job_nxt.state_in      = i_desc.state_in;
          job_nxt.state_out     = i_desc.state_out;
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
          mark_load_nxt         = 1'b0;
          if (i_desc.opcode == OPC_RESUME) begin
            state_load_nxt = 1'b1;
            state_nxt      = EX_LOAD;
          end else if ((i_desc.opcode == OPC_DECODE) && i_desc.flags.keep) begin
            state_clear_nxt = 1'b1;
            state_nxt       = EX_CLEAR;
          end else begin
            peel_start_nxt = 1'b1;
            state_nxt      = EX_PEEL;
          end
        end
      end

      // generation word cleared, before anything else is written
      EX_CLEAR: begin
        if (i_state_done) begin
          if (i_halt) begin
            outcome_nxt = halt_outcome;
            done_nxt    = 1'b1;
            state_nxt   = EX_IDLE;
          end else if (stopping || i_state_res.bus_error || i_state_res.ecc_error) begin
            if (stopping) begin
              outcome_nxt = stopping_outcome;
            end else begin
              outcome_nxt = i_state_res.bus_error ? OUT_BUS_ERROR : OUT_ECC_ERROR;
            end
            failed_nxt  = 1'b1;
            unknown_nxt = 1'b1;
            bitmap_go   = 1'b1;
          end else begin
            peel_start_nxt = 1'b1;
            state_nxt      = EX_PEEL;
          end
        end
      end

      // state-in loaded ahead of a structure phase
      EX_LOAD: begin
        if (i_state_done) begin
          if (i_halt) begin
            outcome_nxt = halt_outcome;
            done_nxt    = 1'b1;
            state_nxt   = EX_IDLE;
          end else if (mark_load_r) begin
            // The load ahead of the marking phase keeps CRC_ERROR
            if (stopping || i_state_res.bad || i_state_res.bus_error || i_state_res.ecc_error) begin
              if (stopping) begin
                outcome_nxt = stopping_outcome;
              end
              unknown_nxt = 1'b1;
              bitmap_go   = 1'b1;
            end else begin
              peel_start_nxt = 1'b1;
              state_nxt      = EX_MARK;
            end
          end else if (stopping || i_state_res.bad || i_state_res.bus_error ||
                       i_state_res.ecc_error) begin
            if (stopping) begin
              outcome_nxt = stopping_outcome;
            end else if (i_state_res.bad) begin
              outcome_nxt = OUT_BAD_STATE;
            end else begin
              outcome_nxt = i_state_res.bus_error ? OUT_BUS_ERROR : OUT_ECC_ERROR;
            end
            res_nxt.inactivations = '0;
            res_nxt.rank          = '0;
            res_nxt.residual      = '0;
            failed_nxt            = 1'b1;
            unknown_nxt           = 1'b1;
            bitmap_go             = 1'b1;
          end else if ((job_r.attempt == '0) && chain_short) begin
            // The scratch area is smaller than the slots the chain holds
            outcome_nxt = OUT_BAD_DESC;
            done_nxt    = 1'b1;
            state_nxt   = EX_IDLE;
          end else begin
            peel_start_nxt = 1'b1;
            state_nxt      = EX_PEEL;
          end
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
          if (resume) begin
            res_nxt.arrivals_used = i_resume_sum.used;
          end
          if (elim) begin
            res_nxt.cap_erasures = 1'b0;
            res_nxt.cap_inact = 1'b0;
            res_nxt.inactivations = i_state_info.inactivations;
            res_nxt.rank             = i_state_info.inactivations - i_state_info.free_count +
                i_resume_sum.new_pivots;
            res_nxt.new_pivots = i_resume_sum.new_pivots;
            res_nxt.newly_determined = i_resume_sum.determined;
          end
          if (i_halt) begin
            outcome_nxt = halt_outcome;
            done_nxt    = 1'b1;
            state_nxt   = EX_IDLE;
          end else if (stopping || i_peel_sum.bus_error || i_peel_sum.ecc_error ||
                       (resume && (i_resume_sum.bus_error || i_resume_sum.ecc_error))) begin
            if (stopping) begin
              outcome_nxt = stopping_outcome;
            end else if (i_peel_sum.bus_error || (resume && i_resume_sum.bus_error)) begin
              outcome_nxt = OUT_BUS_ERROR;
            end else begin
              outcome_nxt = OUT_ECC_ERROR;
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
          end else if (elim) begin
            // An ELIM RESUME has data work exactly when an arrival added a pivot
            if (i_resume_sum.new_pivots != '0) begin
              state_nxt = EX_CHECK;
            end else begin
              bitmap_go = 1'b1;
            end
          end else if (check_data || open_data) begin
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
        end else if (scratch_need > NEED_W'(job_r.scratch_slots)) begin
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
            structure_go      = 1'b1;
            structure_mark    = 1'b1;
          end else if (i_sched_res.crc_error) begin
            // Re-decode from the structure phase with the failed segments erased
            job_nxt.attempt   = job_r.attempt + 1'b1;
            job_nxt.crc_erase = 1'b1;
            res_nxt.attempts  = res_r.attempts + 1'b1;
            structure_go      = 1'b1;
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
          end else if (stopping || !loc_one) begin
            if (stopping) begin
              outcome_nxt = stopping_outcome;
            end else begin
              outcome_nxt = loc.ecc_error ? OUT_ECC_ERROR : OUT_ERRORS_DET;
            end
            // A segment located as the stop came is marked, and the bitmap
            // lists it
            if (loc_one) begin
              res_nxt.located      = res_r.located + 1'b1;
              res_nxt.last_located = loc.seg;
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
            structure_go         = 1'b1;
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
          save_go = job_r.flags.keep && !i_halt &&
              ((outcome_nxt == OUT_COMPLETE) || (outcome_nxt == OUT_PARTIAL));
          if (save_go) begin
            state_save_nxt = 1'b1;
            state_nxt      = EX_SAVE;
          end else begin
            done_nxt  = 1'b1;
            state_nxt = EX_IDLE;
          end
        end
      end

      // state image and generation word, after the bitmap
      EX_SAVE: begin
        if (i_state_done) begin
          if (i_state_res.bus_error || i_state_res.ecc_error) begin
            outcome_nxt       = i_state_res.bus_error ? OUT_BUS_ERROR : OUT_ECC_ERROR;
            res_nxt.recovered = '0;
            res_nxt.restored  = '0;
          end else begin
            res_nxt.kept = 1'b1;
          end
          done_nxt  = 1'b1;
          state_nxt = EX_IDLE;
        end
      end

      default: state_nxt = EX_IDLE;
    endcase

    // A RESUME loads state-in ahead of every structure phase
    if (structure_go) begin
      if (resume) begin
        state_load_nxt = 1'b1;
        mark_load_nxt  = structure_mark;
        state_nxt      = EX_LOAD;
      end else begin
        peel_start_nxt = 1'b1;
        state_nxt      = structure_mark ? EX_MARK : EX_PEEL;
      end
    end

    // The RESUME counts stand only in a COMPLETE or PARTIAL record
    if (done_nxt && (outcome_nxt != OUT_COMPLETE) && (outcome_nxt != OUT_PARTIAL)) begin
      res_nxt.new_pivots       = '0;
      res_nxt.arrivals_used    = '0;
      res_nxt.newly_determined = '0;
    end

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
      mark_load_r    <= 1'b0;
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
      mark_load_r    <= mark_load_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    stop_cause_r <= stop_cause_nxt;
  end

  // Fields of other job kinds and counts that the record does not carry
  logic unused;
  assign unused = ^{i_desc.tag, i_desc.edge_base, i_desc.ptr_base, i_desc.target, i_prof.valid,
                    i_prof.edges, i_prof.edge_base, i_prof.ptr_base, i_peel_sum.rec_len,
                    i_peel_sum.rec_first, i_peel_sum.stalled, i_state_info.generation,
                    i_state_info.free, i_state_info.open_count, i_resume_sum.arrivals,
                    i_resume_sum.touched};

  // The bitmap phase and the image write are never stopped, because the job
  // counts as completed once its bitmap phase has started
  assign o_stoppable = (state_r != EX_IDLE) && (state_r != EX_BITMAP_CHECK) &&
      (state_r != EX_BITMAP) && (state_r != EX_SAVE);
  assign o_abort = stop_r && ((state_r == EX_PEEL) || (state_r == EX_MARK) ||
      (state_r == EX_GFINV) || (state_r == EX_DATA) || (state_r == EX_COMMIT) ||
      (state_r == EX_LOCATE) || (state_r == EX_CLEAR) || (state_r == EX_LOAD));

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
      EX_CLEAR:        o_phase = JP_STATE_CLEAR;
      EX_LOAD:         o_phase = JP_STATE_LOAD;
      EX_SAVE:         o_phase = JP_STATE_SAVE;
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
    state_r == EX_BITMAP |=> (state_r == EX_BITMAP) || (state_r == EX_IDLE) ||
      (state_r == EX_SAVE));

  a_writing_pass_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != EX_BITMAP) && (state_nxt == EX_BITMAP) |->
      failed_nxt || (state_r == EX_BITMAP_CHECK));

  a_parity_only_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_PEEL) && i_peel_done && parity_only && !check_data && !open_data && !elim &&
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

  // Every located segment starts an attempt, unless a stop ends the job
  a_located_below_attempts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != EX_IDLE |-> (8'(res_r.located) < res_r.attempts) ||
      ((8'(res_r.located) == res_r.attempts) && stop_r && failed_r && (state_r == EX_BITMAP)));

  a_located_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_LOCATE) && loc_done && loc_one && !i_halt |->
      (res_nxt.located == res_r.located + 1'b1) && (res_nxt.last_located == loc.seg));

  // A data or location phase that ends stopped or failed leaves the erasure
  // set known, so the writing pass lists the failed segments with it
  a_data_stop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_DATA) && i_sched_done && !i_halt &&
      (stopping || i_sched_res.bus_error || i_sched_res.ecc_error) |->
      bitmap_go && failed_nxt && !unknown_nxt);

  a_locate_stop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_LOCATE) && loc_done && !i_halt && (stopping || !loc_one) |->
      bitmap_go && failed_nxt && !unknown_nxt);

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

  // State image operations: one at a time, each answered once
  logic state_open_r;
  logic state_start;
  logic cleared_r;
  logic loaded_r;

  assign state_start = o_state_clear || o_state_load || o_state_save;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_open_r <= 1'b0;
      cleared_r    <= 1'b0;
      loaded_r     <= 1'b0;
    end else begin
      if (state_start) begin
        state_open_r <= 1'b1;
      end else if (i_state_done) begin
        state_open_r <= 1'b0;
      end
      if (i_start) begin
        cleared_r <= 1'b0;
      end else if ((state_r == EX_CLEAR) && i_state_done) begin
        cleared_r <= 1'b1;
      end
      if (peel_start_r) begin
        loaded_r <= 1'b0;
      end else if ((state_r == EX_LOAD) && i_state_done) begin
        loaded_r <= 1'b1;
      end
    end
  end

  a_state_start_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_state_clear, o_state_load, o_state_save}
  ));

  a_state_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_start |-> !state_open_r);

  a_state_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_state_done |-> state_open_r && !state_start);

  a_state_open_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_open_r || state_start |->
      (state_r == EX_CLEAR) || (state_r == EX_LOAD) || (state_r == EX_SAVE));

  a_state_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_start |=> !state_start);

  a_clear_decode_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == EX_CLEAR |-> (job_r.opcode == OPC_DECODE) && job_r.flags.keep &&
      (job_r.attempt == '0));

  a_load_resume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == EX_LOAD |-> resume);

  a_save_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == EX_SAVE |-> job_r.flags.keep && !failed_r);

  a_no_abort_in_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == EX_SAVE |-> !o_abort);

  // A DECODE with KEEP writes nothing before its clear has been answered
  a_clear_before_structure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    peel_start_r && (job_r.opcode == OPC_DECODE) && job_r.flags.keep |-> cleared_r);

  a_load_before_structure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peel_start_r && resume |-> loaded_r);

  // The record of a KEEP job that kept its outcome follows the generation word
  a_kept_after_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r && job_r.flags.keep && ((outcome_r == OUT_COMPLETE) || (outcome_r == OUT_PARTIAL)) &&
      !i_halt |-> res_r.kept);

  a_kept_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_r.kept |-> job_r.flags.keep);

  a_resume_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r && (outcome_r != OUT_COMPLETE) && (outcome_r != OUT_PARTIAL) |->
      (res_r.new_pivots == '0) && (res_r.arrivals_used == '0) && (res_r.newly_determined == '0));

  a_elim_resume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) elim && (state_r != EX_IDLE) |-> resume);

  a_mark_load_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_LOAD) && mark_load_r |-> failed_r && (outcome_r == OUT_CRC_ERROR || stop_r));
  // verilator coverage_on
`endif

endmodule
