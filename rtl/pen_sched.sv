// ============================================================================
// pen_sched.sv : data-phase program of symbol operations
// ============================================================================

module pen_sched
  import pen_pkg::*;
  import pen_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job control
    input  job_t                      i_job,
    input  logic                      i_start,
    input  phase_e                    i_phase,
    input  logic                      i_failed,
    input  logic                      i_unknown,
    output logic                      o_done,
    output sched_res_t                o_res,
    input  logic                      i_abort,
    input  logic                      i_rs_ok,
    input  logic       [RS_RES_W-1:0] i_rs_residual,
    // The walk bounds and the erased count are read from the summary
    /* verilator lint_off UNUSEDSIGNAL */
    input  peel_sum_t                 i_peel_sum,
    /* verilator lint_on UNUSEDSIGNAL */

    // Loaded image and RESUME result, of which the kind, erased count and
    // list lengths are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  state_info_t i_state_info,
    input  resume_sum_t i_resume_sum,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gf2_vec_t    i_pivots,

    // Record reads
    output logic             o_rec_req_valid,
    output logic [REC_W-1:0] o_rec_req,
    input  logic             i_rec_req_ready,
    input  logic             i_rec_rsp_valid,
    input  rec_t             i_rec_rsp,
    input  logic             i_rec_rsp_ecc,

    // Variable state reads
    output logic                o_var_req_valid,
    output logic    [IDX_W-1:0] o_var_req,
    input  logic                i_var_req_ready,
    input  logic                i_var_rsp_valid,
    input  vstate_t             i_var_rsp,
    input  logic                i_var_rsp_ecc,

    // Elimination result queries
    output logic                    o_dq_valid,
    output logic        [COL_W-1:0] o_dq_index,
    input  logic                    i_dq_rsp_valid,
    input  dense_info_t             i_dq_rsp,

    // Row list lookups
    output logic    o_row_req_valid,
    output lk_req_t o_row_req,
    input  logic    i_row_req_ready,
    input  logic    i_row_rsp_valid,
    input  lk_rsp_t i_row_rsp,
    output logic    o_row_rsp_ready,

    // Vector reads
    output logic                  o_vr_valid,
    output logic     [IORD_W-1:0] o_vr_ordinal,
    input  logic                  i_vr_ready,
    input  logic                  i_vr_rsp_valid,
    input  gf2_vec_t              i_vr_rsp,
    input  logic                  i_vr_rsp_ecc,

    // Recovery matrix reads
    output logic     o_m_req_valid,
    output gfm_req_t o_m_req,
    input  logic     i_m_rsp_valid,
    input  gfm_rsp_t i_m_rsp,

    // Symbol operations
    output logic  o_op_valid,
    output xop_t  o_op,
    input  logic  i_op_ready,
    input  logic  i_xdone,
    input  xres_t i_xres,
    input  logic  i_check_failed
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // phase control
  sched_state_e                state_r;
  sched_state_e                state_nxt;
  phase_e                      phase_r;
  phase_e                      walk_phase;
  logic                        check_r;
  logic                        failed_r;
  logic                        unknown_r;
  logic         [STRIPE_W-1:0] last_stripe_r;
  logic         [ BEATS_W-1:0] last_beats_r;
  logic         [ BEATS_W-1:0] seg_beats_r;
  logic         [     REC_W:0] rec_first_r;
  logic         [   IDX_W-1:0] synd_base_r;
  logic                        dense_r;
  logic                        err_r;
  logic                        err_nxt;
  logic                        abort_r;
  logic                        stop;
  logic                        done_r;
  logic                        phase_end;
  sched_res_t                  res_r;
  sched_res_t                  res_nxt;
  logic                        end_accept;
  logic                        op_valid;
  xop_t                        op;
  logic                        op_ready;
  logic                        rs_job;
  logic                        walk_record;
  logic         [ BEATS_W-1:0] job_beats;
  logic         [ BEATS_W-1:0] job_beats_less;

  // failed residual checks
  logic                        check_failed;
  logic                        halt;
  logic                        keep_valid;
  logic         [STRIPE_W-1:0] keep_stripe;

  // items
  item_t                       item_head;
  logic                        item_valid;
  logic                        item_pop;
  logic                        walk_idle;

  // token stage
  logic                        tk_members_r;
  logic                        tk_members_nxt;
  logic                        tk_exclude_r;
  logic                        tk_exclude_nxt;
  logic                        tk_bits_r;
  logic                        tk_bits_nxt;
  gf2_vec_t                    tk_transform_r;
  gf2_vec_t                    tk_transform_nxt;
  logic         [   IDX_W-1:0] tk_var_r;
  logic         [   IDX_W-1:0] tk_var_nxt;
  gf2_vec_t                    transform_rest;
  logic         [   COL_W-1:0] transform_low;
  logic                        var_req_valid_r;
  logic                        var_req_valid_nxt;
  logic         [   IDX_W-1:0] var_req_r;
  logic         [   IDX_W-1:0] var_req_nxt;
  logic         [CREDIT_W-1:0] var_inflight_r;
  logic         [CREDIT_W-1:0] var_inflight_nxt;
  logic                        var_ok;
  logic                        head_read;
  logic                        var_issue;
  logic         [   IDX_W-1:0] var_index;
  logic                        member_read;
  logic                        row_take;
  logic                        tok_push;
  token_t                      tok_in;
  token_t                      tok_head;
  logic                        tok_valid;
  logic                        tok_full;
  logic                        tok_pop;

  // variable state responses
  var_entry_t                  var_fifo_in;
  var_entry_t                  var_head;
  logic                        var_valid;
  logic                        var_full;
  logic                        var_pop;

  // work slots of KEEP and RESUME
  logic                        keep_slots;
  logic         [  ADDR_W-1:0] scratch_base_r;
  logic         [STRIDE_W-1:0] work_step_r;
  logic         [  ADDR_W-1:0] work_base_r;
  logic         [  ADDR_W-1:0] work_step_long;
  logic         [ADDR_HALF_W:0] base_low_r;
  logic         [ADDR_W-ADDR_HALF_W-1:0] base_high_r;
  logic         [ADDR_W-ADDR_HALF_W-1:0] base_high_carry_r;
  job_t                        work_job;

  // RESUME program of an ELIM image
  logic                        resume_elim;
  logic                        resume_start;
  logic                        resume_prog;
  logic                        resume_idle;
  logic                        res_rec_req_valid;
  logic         [   REC_W-1:0] res_rec_req;
  logic                        walk_rec_req_valid;
  logic         [   REC_W-1:0] walk_rec_req;
  logic                        res_var_req_valid;
  logic         [   IDX_W-1:0] res_var_req;
  logic                        res_dq_valid;
  logic         [   COL_W-1:0] res_dq_index;
  logic                        walk_dq_valid;
  logic         [   COL_W-1:0] walk_dq_index;
  logic                        res_op_valid;
  xop_t                        res_op;

  // RS program
  logic                        rs_prog;
  logic                        var_rsp_own;
  logic                        rs_start;
  logic                        rs_err;
  logic                        rs_var_req_valid;
  logic         [   IDX_W-1:0] rs_var_req;
  logic                        rs_op_valid;
  xop_t                        rs_op;
  logic                        gen_op_valid;
  xop_t                        gen_op;
  vstate_t                     var_rsp_state;

  // generator counts
  logic         [        15:0] gen_recovered;
  logic         [        15:0] gen_restored;
  logic         [        15:0] gen_unrecovered;
  logic                        gen_incomplete;

  // ==========================================================================
  // Phase control
  // ==========================================================================

  // The check pass walks as the bitmap phase does, and its END is taken here
  // instead of by pen_xeng, which sees no operation of the pass
  assign walk_phase     = (i_phase == PH_BITMAP_CHECK) ? PH_BITMAP : i_phase;
  assign rs_job         = (i_job.kind == KIND_RS);
  assign walk_record    = (walk_phase == PH_DATA || walk_phase == PH_COMMIT) && !rs_job;
  assign job_beats      = BEATS_W'(i_job.seg_size >> BEAT_SHIFT);
  assign job_beats_less = job_beats - BEATS_W'(1);
  assign op_ready       = i_op_ready || check_r;
  assign end_accept     = op_valid && op_ready && (op.kind == XOP_END);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      SCHED_IDLE: begin
        if (i_start) begin
          state_nxt = SCHED_RUN;
        end
      end
      SCHED_RUN: begin
        if (end_accept) begin
          state_nxt = check_r ? SCHED_IDLE : SCHED_WAIT;
        end
      end
      SCHED_WAIT: begin
        if (i_xdone) begin
          state_nxt = SCHED_IDLE;
        end
      end
      default: begin
        state_nxt = SCHED_IDLE;
      end
    endcase
  end

  assign phase_end = ((state_r == SCHED_WAIT) && i_xdone) || ((state_r == SCHED_RUN) && check_r
                                                                 && end_accept);

  // Uncorrectable words on any read port end the walk, and so does an abort
  // seen while running
  assign stop = err_r || abort_r;

  always_comb begin
    err_nxt = err_r;
    if ((i_rec_rsp_valid && i_rec_rsp_ecc) || (var_rsp_own && !rs_prog && i_var_rsp_ecc)
        || (i_row_rsp_valid && o_row_rsp_ready && i_row_rsp.ecc_error)
        || (i_vr_rsp_valid && i_vr_rsp_ecc && resume_prog && (state_r == SCHED_RUN))) begin
      err_nxt = 1'b1;
    end
    if (i_start) begin
      err_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= SCHED_IDLE;
      phase_r       <= PH_DATA;
      check_r       <= 1'b0;
      failed_r      <= 1'b0;
      unknown_r     <= 1'b0;
      last_stripe_r <= '0;
      last_beats_r  <= '0;
      seg_beats_r   <= '0;
      rec_first_r   <= '0;
      synd_base_r   <= '0;
      dense_r       <= 1'b0;
      err_r         <= 1'b0;
      abort_r       <= 1'b0;
      done_r        <= 1'b0;
      res_r         <= '0;
    end else begin
      state_r <= state_nxt;
      err_r   <= err_nxt;
      abort_r <= !i_start && (abort_r || (i_abort && state_r == SCHED_RUN));
      done_r  <= phase_end;
      if (i_start) begin
        phase_r       <= walk_phase;
        check_r       <= (i_phase == PH_BITMAP_CHECK);
        failed_r      <= i_failed;
        unknown_r     <= i_unknown;
        rec_first_r   <= i_peel_sum.rec_first;
        // Syndrome slots are used only within capacity, with at most 4,096
        // erased. With KEEP they follow the two slots of every erased
        // variable.
        synd_base_r   <= keep_slots ? IDX_W'({i_peel_sum.erased, 1'b0}) : IDX_W'(i_peel_sum.erased);
        dense_r       <= (i_peel_sum.inactivations != '0) && !i_peel_sum.cap_inact;
        last_stripe_r <= STRIPE_W'(job_beats_less >> STRIPE_BEAT_W);
        last_beats_r  <= BEATS_W'(job_beats_less[STRIPE_BEAT_W-1:0]) + BEATS_W'(1);
        seg_beats_r   <= job_beats;
      end
      if (phase_end) begin
        res_r <= res_nxt;
      end
    end
  end

  // Result of the phase, with the counts of the bitmap phase
  always_comb begin
    res_nxt           = '0;
    res_nxt.ecc_error = err_r;
    if (!check_r) begin
      res_nxt.bus_error    = i_xres.bus_error;
      res_nxt.ecc_error    = i_xres.ecc_error || err_r || (rs_prog && rs_err);
      res_nxt.crc_error    = i_xres.crc_error;
      res_nxt.crc_failures = i_xres.crc_failures;
      res_nxt.check_error  = i_xres.check_error;
    end
    if (phase_r == PH_BITMAP) begin
      res_nxt.recovered   = gen_recovered;
      res_nxt.restored    = gen_restored;
      res_nxt.unrecovered = gen_unrecovered;
      res_nxt.incomplete  = gen_incomplete;
    end
  end

  // Handshake outputs are gated by the reset, because the registers behind
  // them only clear at the end of the first reset cycle.
  assign o_done = done_r && i_rst_n;
  assign o_res = res_r;

  // ==========================================================================
  // Work slots
  // ==========================================================================

  // A job with KEEP and every RESUME keep scratch slot 0 for the generation
  // word. The programs form work slot j at the scratch base of work_job,
  // which is one stride above that of the job. The job is registered before
  // the sum, and the halves of the sum are registered before the carry of
  // the low half selects the high one, because synthesis merged the two
  // high sums of a carry select into one ripple adder, which missed the
  // clock in the netlist of pen_top. The job is held from its dispatch, so
  // the base is final three cycles later, long before the data phase.
  assign keep_slots = i_job.flags.keep || (i_job.opcode == OPC_RESUME);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_base_r    <= '0;
      work_step_r       <= '0;
      base_low_r        <= '0;
      base_high_r       <= '0;
      base_high_carry_r <= '0;
      work_base_r       <= '0;
    end else begin
      scratch_base_r    <= i_job.scratch_base;
      work_step_r       <= keep_slots ? i_job.stride : '0;
      base_low_r        <= {1'b0, scratch_base_r[ADDR_HALF_W-1:0]} +
                           {1'b0, work_step_long[ADDR_HALF_W-1:0]};
      base_high_r       <= scratch_base_r[ADDR_W-1:ADDR_HALF_W] +
                           work_step_long[ADDR_W-1:ADDR_HALF_W];
      base_high_carry_r <= scratch_base_r[ADDR_W-1:ADDR_HALF_W] +
                           work_step_long[ADDR_W-1:ADDR_HALF_W] + 1'b1;
      work_base_r       <= {base_low_r[ADDR_HALF_W] ? base_high_carry_r : base_high_r,
                            base_low_r[ADDR_HALF_W-1:0]};
    end
  end

  assign work_step_long = ADDR_W'(work_step_r);

  always_comb begin
    work_job              = i_job;
    work_job.scratch_base = work_base_r;
  end

  // ==========================================================================
  // Failed residual checks
  // ==========================================================================

  assign check_failed = i_check_failed && i_job.flags.check && (phase_r == PH_DATA)
                        && (state_r == SCHED_RUN);

  // ==========================================================================
  // Record and elimination walks
  // ==========================================================================

  pen_sched_walk u_walk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (work_job),
      .i_peel_sum     (i_peel_sum),
      .i_start        (i_start && !rs_start && !resume_start),
      .i_phase        (walk_phase),
      .i_walk_record  (walk_record),
      .i_stop         (stop),
      .i_last_stripe  (last_stripe_r),
      .i_halt         (halt),
      .i_keep_valid   (keep_valid),
      .i_keep_stripe  (keep_stripe),
      .o_rec_req_valid(walk_rec_req_valid),
      .o_rec_req      (walk_rec_req),
      .i_rec_req_ready(i_rec_req_ready && !resume_prog),
      .i_rec_rsp_valid(i_rec_rsp_valid && !resume_prog),
      .i_rec_rsp      (i_rec_rsp),
      .i_rec_rsp_ecc  (i_rec_rsp_ecc),
      .o_dq_valid     (walk_dq_valid),
      .o_dq_index     (walk_dq_index),
      .i_dq_rsp_valid (i_dq_rsp_valid && !resume_prog),
      .i_dq_rsp       (i_dq_rsp),
      .o_row_req_valid(o_row_req_valid),
      .o_row_req      (o_row_req),
      .i_row_req_ready(i_row_req_ready),
      .o_item_valid   (item_valid),
      .o_item         (item_head),
      .i_item_pop     (item_pop),
      .o_idle         (walk_idle)
  );

  // ==========================================================================
  // Token stage
  // ==========================================================================

  // A row entry equal to the resolved variable, an empty list or a word with
  // an ECC error becomes a token without a vstate read, so the entry still
  // ends on its last token. After a stop the lists are still taken, without
  // reads.
  assign var_ok = (!var_req_valid_r || i_var_req_ready)
                  && (var_inflight_r < CREDIT_W'(PORT_CREDITS));
  assign head_read = !stop || (phase_r == PH_BITMAP);
  assign member_read = !stop && !i_row_rsp.empty && !i_row_rsp.ecc_error
                       && !(tk_exclude_r && (i_row_rsp.index == tk_var_r));
  assign o_row_rsp_ready = i_rst_n && tk_members_r && !tok_full && (!member_read || var_ok);
  assign row_take = i_row_rsp_valid && o_row_rsp_ready;

  // Lowest pivot source left in the transform
  always_comb begin
    transform_rest = tk_transform_r & (tk_transform_r - 1'b1);
    transform_low  = '0;
    for (int source = INACT_MAX - 1; source >= 0; source--) begin
      if (tk_transform_r[source]) begin
        transform_low = COL_W'(source);
      end
    end
  end

  always_comb begin
    tk_members_nxt   = tk_members_r;
    tk_exclude_nxt   = tk_exclude_r;
    tk_bits_nxt      = tk_bits_r;
    tk_transform_nxt = tk_transform_r;
    tk_var_nxt       = tk_var_r;
    item_pop         = 1'b0;
    tok_push         = 1'b0;
    tok_in           = '0;
    var_issue        = 1'b0;
    var_index        = '0;

    if (tk_members_r) begin
      if (row_take) begin
        tok_push     = 1'b1;
        tok_in.kind  = member_read ? TOK_MEMBER : TOK_SKIP;
        tok_in.read  = member_read;
        tok_in.last  = i_row_rsp.last || i_row_rsp.empty;
        tok_in.ecc   = i_row_rsp.ecc_error;
        tok_in.index = i_row_rsp.index;
        var_issue    = member_read;
        var_index    = i_row_rsp.index;
        if (i_row_rsp.last || i_row_rsp.empty) begin
          tk_members_nxt = 1'b0;
        end
      end

    end else if (tk_bits_r) begin

      // one syndrome a cycle, and a bare last token for an empty transform
      if (!tok_full) begin
        tok_push         = 1'b1;
        tok_in.kind      = (tk_transform_r == '0) ? TOK_SKIP : TOK_SYND;
        tok_in.last      = (transform_rest == '0);
        tok_in.index     = IDX_W'(transform_low);
        tk_transform_nxt = transform_rest;
        if (transform_rest == '0) begin
          tk_bits_nxt = 1'b0;
        end
      end

    end else if (item_valid && !tok_full) begin
      tok_in.walk   = item_head.walk;
      tok_in.entry  = item_head.entry;
      tok_in.stripe = item_head.stripe;
      tok_in.index  = item_head.var_index;
      unique case (item_head.kind)
        ITEM_END: begin
          item_pop    = 1'b1;
          tok_push    = 1'b1;
          tok_in.kind = TOK_END;
          tok_in.last = 1'b1;
        end
        ITEM_ENTRY: begin
          // a syndrome or a residual check has no variable of its own
          if ((item_head.walk == WALK_SYND) || (item_head.walk == WALK_RESID)) begin
            item_pop       = 1'b1;
            tok_push       = 1'b1;
            tok_in.kind    = TOK_HEAD;
            tk_members_nxt = 1'b1;
            tk_exclude_nxt = 1'b0;
          end else if (var_ok || !head_read) begin
            item_pop       = 1'b1;
            tok_push       = 1'b1;
            tok_in.kind    = TOK_HEAD;
            tok_in.read    = head_read;
            var_issue      = head_read;
            var_index      = item_head.var_index;
            tk_members_nxt = 1'b1;
            tk_exclude_nxt = 1'b1;
            tk_var_nxt     = item_head.var_index;
          end
        end
        ITEM_COL: begin
          if (var_ok || !head_read) begin
            item_pop         = 1'b1;
            tok_push         = 1'b1;
            tok_in.kind      = TOK_HEAD;
            tok_in.read      = head_read;
            var_issue        = head_read;
            var_index        = item_head.var_index;
            tk_bits_nxt      = 1'b1;
            tk_transform_nxt = item_head.transform;
          end
        end
        default: begin
          if (unknown_r && phase_r == PH_BITMAP) begin
            item_pop    = 1'b1;
            tok_push    = 1'b1;
            tok_in.kind = TOK_HEAD;
            tok_in.last = 1'b1;
          end else if (var_ok || !head_read) begin
            item_pop    = 1'b1;
            tok_push    = 1'b1;
            tok_in.kind = TOK_HEAD;
            tok_in.read = head_read;
            tok_in.last = 1'b1;
            var_issue   = head_read;
            var_index   = item_head.var_index;
          end
        end
      endcase
    end

    if (i_start) begin
      tk_members_nxt = 1'b0;
      tk_bits_nxt    = 1'b0;
    end
  end

  always_comb begin
    var_req_valid_nxt = var_req_valid_r && !i_var_req_ready;
    var_req_nxt       = var_req_r;
    if (var_issue) begin
      var_req_valid_nxt = 1'b1;
      var_req_nxt       = var_index;
    end

    var_inflight_nxt = var_inflight_r;
    if (var_issue && !var_pop) begin
      var_inflight_nxt = var_inflight_r + 1'b1;
    end else if (!var_issue && var_pop) begin
      var_inflight_nxt = var_inflight_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tk_members_r    <= 1'b0;
      tk_exclude_r    <= 1'b0;
      tk_bits_r       <= 1'b0;
      tk_transform_r  <= '0;
      tk_var_r        <= '0;
      var_req_valid_r <= 1'b0;
      var_req_r       <= '0;
      var_inflight_r  <= '0;
    end else begin
      tk_members_r    <= tk_members_nxt;
      tk_exclude_r    <= tk_exclude_nxt;
      tk_bits_r       <= tk_bits_nxt;
      tk_transform_r  <= tk_transform_nxt;
      tk_var_r        <= tk_var_nxt;
      var_req_valid_r <= var_req_valid_nxt;
      var_req_r       <= var_req_nxt;
      var_inflight_r  <= var_inflight_nxt;
    end
  end

  always_comb begin
    if (rs_prog) begin
      o_var_req_valid = rs_var_req_valid;
      o_var_req       = rs_var_req;
    end else if (resume_prog) begin
      o_var_req_valid = res_var_req_valid;
      o_var_req       = res_var_req;
    end else begin
      o_var_req_valid = var_req_valid_r && i_rst_n;
      o_var_req       = var_req_r;
    end
  end

  pen_fifo #(
      .WIDTH($bits(token_t)),
      .DEPTH(TOKEN_DEPTH)
  ) u_tok_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (tok_push),
      .i_data (tok_in),
      .i_pop  (tok_pop),
      .o_valid(tok_valid),
      .o_data (tok_head),
      .o_empty(),
      .o_full (tok_full),
      .o_free ()
  );

  // Erased segments of an RS job are determined when the inversion solved
  always_comb begin
    var_rsp_state          = i_var_rsp;
    var_rsp_state.resolved = i_var_rsp.resolved || (rs_job && i_rs_ok && i_var_rsp.erased);
  end

  assign var_fifo_in.ecc   = i_var_rsp_ecc;
  assign var_fifo_in.state = var_rsp_state;

  pen_fifo #(
      .WIDTH($bits(var_entry_t)),
      .DEPTH(PORT_CREDITS)
  ) u_var_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (var_rsp_own && !rs_prog && !resume_prog),
      .i_data (var_fifo_in),
      .i_pop  (var_pop),
      .o_valid(var_valid),
      .o_data (var_head),
      .o_empty(),
      .o_full (var_full),
      .o_free ()
  );

  // ==========================================================================
  // Operation generator
  // ==========================================================================

  pen_sched_gen u_gen (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job         (work_job),
      .i_start       (i_start),
      .i_phase       (phase_r),
      .i_check       (check_r),
      .i_failed      (failed_r),
      .i_unknown     (unknown_r),
      .i_err         (stop),
      .i_last_stripe (last_stripe_r),
      .i_last_beats  (last_beats_r),
      .i_seg_beats   (seg_beats_r),
      .i_rec_first   (rec_first_r),
      .i_erased      (synd_base_r),
      .i_dense       (dense_r),
      .i_check_failed(check_failed && !rs_prog),
      .o_halt        (halt),
      .o_keep_valid  (keep_valid),
      .o_keep_stripe (keep_stripe),
      .i_tok_valid   (tok_valid),
      .i_tok         (tok_head),
      .o_tok_pop     (tok_pop),
      .i_var_valid   (var_valid),
      .i_var         (var_head),
      .o_var_pop     (var_pop),
      .o_op_valid    (gen_op_valid),
      .o_op          (gen_op),
      .i_op_ready    (op_ready && !rs_prog && !resume_prog),
      .o_recovered   (gen_recovered),
      .o_restored    (gen_restored),
      .o_unrecovered (gen_unrecovered),
      .o_incomplete  (gen_incomplete)
  );

  // ==========================================================================
  // RS program
  // ==========================================================================

  // The data and commit phases of an RS job come from pen_sched_rs, which
  // then owns the operation stream and the variable state port.
  assign rs_start = i_start && rs_job && (walk_phase != PH_BITMAP);
  assign rs_prog = rs_job && (phase_r != PH_BITMAP);

  // The variable state port is shared with pen_gfinv, whose reads are only
  // out while this unit is idle.
  assign var_rsp_own = i_var_rsp_valid && (state_r == SCHED_RUN);

  pen_sched_rs u_rs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (work_job),
      .i_abort        (abort_r),
      .i_start        (rs_start),
      .i_phase        (walk_phase),
      .i_last_stripe  (last_stripe_r),
      .i_last_beats   (last_beats_r),
      .i_seg_beats    (seg_beats_r),
      .i_rs_residual  (i_rs_residual),
      .i_check_failed (check_failed),
      .o_err          (rs_err),
      .o_var_req_valid(rs_var_req_valid),
      .o_var_req      (rs_var_req),
      .i_var_req_ready(i_var_req_ready && rs_prog),
      .i_var_rsp_valid(var_rsp_own && rs_prog),
      .i_var_rsp      (i_var_rsp),
      .i_var_rsp_ecc  (i_var_rsp_ecc),
      .o_m_req_valid  (o_m_req_valid),
      .o_m_req        (o_m_req),
      .i_m_rsp_valid  (i_m_rsp_valid),
      .i_m_rsp        (i_m_rsp),
      .o_op_valid     (rs_op_valid),
      .o_op           (rs_op),
      .i_op_ready     (i_op_ready && rs_prog)
  );

  // ==========================================================================
  // RESUME program of an ELIM image
  // ==========================================================================

  // Its data and commit phases come from pen_sched_resume, which then owns
  // the record, variable state, query and operation ports. Its bitmap phase
  // is that of a DECODE.
  assign resume_elim = (i_job.opcode == OPC_RESUME) && (i_state_info.kind == STATE_ELIM) && !rs_job;
  assign resume_start = i_start && resume_elim && (walk_phase != PH_BITMAP);
  assign resume_prog = resume_elim && (phase_r != PH_BITMAP);

  pen_sched_resume u_resume (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (work_job),
      .i_resume_sum   (i_resume_sum),
      .i_start        (resume_start),
      .i_phase        (walk_phase),
      .i_stop         (stop),
      .i_last_stripe  (last_stripe_r),
      .i_last_beats   (last_beats_r),
      .i_seg_beats    (seg_beats_r),
      .i_erased       (IDX_W'(i_state_info.erased)),
      .i_pivots       (i_pivots),
      .o_rec_req_valid(res_rec_req_valid),
      .o_rec_req      (res_rec_req),
      .i_rec_req_ready(i_rec_req_ready && resume_prog),
      .i_rec_rsp_valid(i_rec_rsp_valid && resume_prog),
      .i_rec_rsp      (i_rec_rsp),
      .i_rec_rsp_ecc  (i_rec_rsp_ecc),
      .o_var_req_valid(res_var_req_valid),
      .o_var_req      (res_var_req),
      .i_var_req_ready(i_var_req_ready && resume_prog),
      .i_var_rsp_valid(var_rsp_own && resume_prog),
      .i_var_rsp      (i_var_rsp),
      .i_var_rsp_ecc  (i_var_rsp_ecc),
      .o_dq_valid     (res_dq_valid),
      .o_dq_index     (res_dq_index),
      .i_dq_rsp_valid (i_dq_rsp_valid && resume_prog),
      .i_dq_rsp       (i_dq_rsp),
      .o_vr_valid     (o_vr_valid),
      .o_vr_ordinal   (o_vr_ordinal),
      .i_vr_ready     (i_vr_ready && resume_prog),
      .i_vr_rsp_valid (i_vr_rsp_valid && resume_prog && (state_r == SCHED_RUN)),
      .i_vr_rsp       (i_vr_rsp),
      .i_vr_rsp_ecc   (i_vr_rsp_ecc),
      .o_op_valid     (res_op_valid),
      .o_op           (res_op),
      .i_op_ready     (i_op_ready && resume_prog),
      .o_idle         (resume_idle)
  );

  assign o_rec_req_valid = resume_prog ? res_rec_req_valid : walk_rec_req_valid;
  assign o_rec_req       = resume_prog ? res_rec_req : walk_rec_req;
  assign o_dq_valid      = resume_prog ? res_dq_valid : walk_dq_valid;
  assign o_dq_index      = resume_prog ? res_dq_index : walk_dq_index;

  always_comb begin
    if (rs_prog) begin
      op_valid = rs_op_valid;
      op       = rs_op;
    end else if (resume_prog) begin
      op_valid = res_op_valid;
      op       = res_op;
    end else begin
      op_valid = gen_op_valid;
      op       = gen_op;
    end
  end

  assign o_op_valid = op_valid && !check_r;
  assign o_op       = op;

`ifndef SYNTHESIS
  // testbench access to the RAM arrays, never synthesized
  // verilator coverage_off
  // ==========================================================================
  // Phase length (simulation only)
  // ==========================================================================

  longint unsigned phase_cycles;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      phase_cycles <= 1;
    end else begin
      phase_cycles <= phase_cycles + 1;
    end
    if (o_done && phase_r == PH_DATA && $test$plusargs("sched_beats")) begin
      $display("MEASURE %-16s cycles=%0d (start to done of the data phase)", "data_phase",
               phase_cycles);
    end
  end
  // verilator coverage_on
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Outstanding counts seen from the ports
  logic [CREDIT_W:0] var_outstanding_r;
  logic [CREDIT_W:0] row_lists_r;
  logic              var_accept;
  logic              row_accept;
  logic              row_list_end;
  logic              var_hold;

  assign var_accept   = o_var_req_valid && i_var_req_ready && !rs_prog && !resume_prog;
  assign row_accept   = o_row_req_valid && i_row_req_ready;
  assign var_hold     = o_var_req_valid && !i_var_req_ready;
  assign row_list_end = row_take && (i_row_rsp.last || i_row_rsp.empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      var_outstanding_r <= '0;
      row_lists_r       <= '0;
    end else begin
      var_outstanding_r <= var_outstanding_r + (CREDIT_W + 1)'(var_accept)
                           - (CREDIT_W + 1)'(var_rsp_own && !rs_prog && !resume_prog);
      row_lists_r <= row_lists_r + (CREDIT_W + 1)'(row_accept) - (CREDIT_W + 1)'(row_list_end);
    end
  end

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SCHED_IDLE);

  a_xdone_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xdone |-> state_r == SCHED_WAIT);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_var_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) var_hold |=> o_var_req_valid);

  a_var_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) var_hold |=> $stable(o_var_req));

  a_var_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    var_inflight_r <= CREDIT_W'(PORT_CREDITS));

  a_var_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    var_outstanding_r <= (CREDIT_W + 1)'(PORT_CREDITS));

  a_var_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    var_rsp_own && !rs_prog && !resume_prog |-> var_outstanding_r != '0);

  a_row_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_take |-> row_lists_r != '0);

  a_requests_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_req_valid || o_var_req_valid || o_row_req_valid || o_dq_valid || o_op_valid
    |-> state_r == SCHED_RUN);

  a_drained_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    end_accept |-> walk_idle && var_inflight_r == '0 && row_lists_r == '0
                   && !tk_members_r && !tk_bits_r && !tok_valid && !var_valid
                   && (!resume_prog || (!res_rec_req_valid && !res_var_req_valid && !o_vr_valid)));

  a_resume_idle_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SCHED_WAIT) && resume_prog |-> resume_idle);

  a_var_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    var_rsp_own && !rs_prog && !resume_prog |-> !var_full);

  a_no_read_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stop && phase_r != PH_BITMAP |-> !var_issue);

  a_check_only_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_r && op_valid |-> (op.kind == XOP_END) && !rs_prog);

  a_check_bitmap_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r |-> phase_r == PH_BITMAP);

  a_vr_resume_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vr_valid |-> resume_prog);

  a_resume_walk_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resume_prog |-> !walk_rec_req_valid && !walk_dq_valid && !o_row_req_valid && !gen_op_valid);

  a_no_query_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop |=> !o_dq_valid);

endmodule
