// ============================================================================
// pen_sched_rs.sv : RS data-phase program and commit
// ============================================================================

module pen_sched_rs
  import pen_pkg::*;
  import pen_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job control
    /* verilator lint_off UNUSEDSIGNAL */
    // The program reads the addresses, shape and flags of the job only
    input  job_t                  i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_abort,
    input  logic                  i_start,
    input  phase_e                i_phase,
    input  logic   [STRIPE_W-1:0] i_last_stripe,
    input  logic   [ BEATS_W-1:0] i_last_beats,
    input  logic   [ BEATS_W-1:0] i_seg_beats,
    input  logic   [RS_RES_W-1:0] i_rs_residual,
    input  logic                  i_check_failed,
    output logic                  o_err,

    // variable state reads
    output logic                o_var_req_valid,
    output logic    [IDX_W-1:0] o_var_req,
    input  logic                i_var_req_ready,
    input  logic                i_var_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The erased bit and ordinal are read
    input  vstate_t             i_var_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                i_var_rsp_ecc,

    // recovery matrix reads
    output logic     o_m_req_valid,
    output gfm_req_t o_m_req,
    input  logic     i_m_rsp_valid,
    input  gfm_rsp_t i_m_rsp,

    // symbol operations
    output logic o_op_valid,
    output xop_t o_op,
    input  logic i_op_ready
);

  localparam int unsigned TGT_W = $clog2(RS_R_MAX);
  localparam int unsigned ERA_W = RS_COL_W + 1;
  localparam int unsigned TCNT_W = ERA_W + 1;
  localparam int unsigned GROUPS = RS_R_MAX / LANES;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // sequencing
  rs_state_e                                    state_r;
  rs_state_e                                    state_nxt;
  phase_e                                       phase_r;
  logic                                         err_r;
  logic                                         abort_r;
  logic                                         err_now;
  logic                                         stop;
  logic                                         encode;
  logic                                         parity_wanted;
  logic                                         scratch_home;
  logic                                         seg_step;
  logic                                         grp_step;
  logic                                         grp_clear;
  logic                                         tgt_step;
  logic                                         fed;
  logic                                         stripe_done;
  rs_state_e                                    stripe_state;
  rs_state_e                                    fetched_state;

  // variable walk
  logic                                         var_req_valid_r;
  logic       [      IDX_W-1:0]                 var_req_r;
  logic       [   CREDIT_W-1:0]                 var_out_r;
  logic                                         var_issue;
  logic                                         var_take;
  logic       [     RS_COL_W:0]                 wk_next_r;
  logic       [     RS_COL_W:0]                 wk_rsp_r;
  logic                                         walk_end;
  logic       [      ERA_W-1:0]                 era_cnt_r;
  // One bit for every 8-bit index, so that no read passes the end
  logic       [2**RS_COL_W-1:0]                 erased_r;
  logic       [   RS_R_MAX-1:0][  RS_COL_W-1:0] tgt_seg_r;
  logic       [   RS_R_MAX-1:0]                 computed_r;
  logic       [   RS_R_MAX-1:0]                 written_r;
  logic       [   RS_R_MAX-1:0]                 resid_lanes;
  logic       [   RS_R_MAX-1:0]                 lanes;
  logic       [     TCNT_W-1:0]                 tgt_cnt;
  logic       [     GROUPS-1:0]                 active;
  logic       [   RS_GRP_W-1:0]                 last_grp;
  logic       [   RS_GRP_W-1:0]                 last_active;
  logic       [      TGT_W-1:0]                 last_tgt;
  logic       [      TGT_W-1:0]                 last_test;

  // residual checks and the early end
  logic       [   RS_RES_W-1:0]                 resid_r;
  logic                                         halt_r;
  logic                                         keep_r;
  logic                                         drain;
  logic                                         bare;

  // program position
  logic       [   STRIPE_W-1:0]                 stripe_r;
  logic       [   RS_COL_W-1:0]                 seg_r;
  logic       [   RS_GRP_W-1:0]                 grp_r;
  logic       [      TGT_W-1:0]                 tgt_r;
  logic                                         first_r;
  logic                                         last_seg;
  logic                                         last_stripe;
  logic       [    BEATS_W-1:0]                 stripe_beats;
  logic       [   OFFSET_W-1:0]                 stripe_offset;

  // recovery matrix column
  logic                                         m_req_valid_r;
  gfm_req_t                                     m_req_r;
  logic       [     RS_GRP_W:0]                 m_out_r;
  logic       [   RS_GRP_W-1:0]                 rsp_grp_r;
  logic       [     GROUPS-1:0][LANES*GF_W-1:0] words_r;
  logic                                         nonzero_r;
  logic                                         m_take;
  logic                                         m_issue;
  logic                                         column_in;
  logic       [      LANES-1:0]                 rsp_mask;
  logic       [ LANES*GF_W-1:0]                 rsp_lanes;

  // operation templates
  op_req_t                                      op_blank;
  op_req_t                                      op_fetch;
  op_req_t                                      op_clear;
  op_req_t                                      op_store;
  op_req_t                                      op_test;
  op_req_t                                      op_bare;
  op_req_t                                      op_copy;
  op_req_t                                      op_end;
  logic                                         emit;
  op_req_t                                      emit_op;
  logic                                         made;
  logic                                         chain_made_r;

  // address pipeline
  logic                                         req_valid_r;
  op_req_t                                      req_r;
  logic                                         mul_valid_r;
  op_part_t                                     mul_r;
  logic                                         sum_valid_r;
  op_sum_t                                      sum_r;
  logic                                         out_valid_r;
  xop_t                                         out_r;
  logic       [     ADDR_W-1:0]                 base_addr;
  terms_t                                       addr_terms;
  terms_t                                       dest_terms;
  split_sum_t                                   addr_split;
  split_sum_t                                   dest_split;
  logic       [     ADDR_W-1:0]                 addr_sum;
  logic       [     ADDR_W-1:0]                 dest_sum;
  logic                                         out_advance;
  logic                                         mul_advance;
  logic                                         sum_advance;
  logic                                         req_free;

  // ==========================================================================
  // Job shape
  // ==========================================================================

  assign encode        = (i_job.opcode == OPC_ENCODE);
  assign parity_wanted = encode || i_job.flags.restore_parity;
  assign scratch_home  = i_job.flags.trailers || i_job.flags.check;
  assign tgt_cnt       = TCNT_W'(era_cnt_r) + TCNT_W'(resid_r);
  assign last_tgt      = TGT_W'(era_cnt_r - 1'b1);
  assign last_test     = TGT_W'(tgt_cnt - 1'b1);
  assign last_grp      = RS_GRP_W'((tgt_cnt - 1'b1) >> $clog2(LANES));
  assign last_seg      = (CNT_W'(seg_r) == i_job.n - 1'b1);
  assign last_stripe   = (stripe_r == i_last_stripe);
  assign stripe_beats  = last_stripe ? i_last_beats : BEATS_W'(STRIPE_BEATS);
  assign stripe_offset = OFFSET_W'({stripe_r, STRIPE_SHIFT'(0)});

  // Residual targets follow the erased ones and are always valid
  always_comb begin
    for (int t = 0; t < RS_R_MAX; t++) begin
      resid_lanes[t] = (TCNT_W'(t) >= TCNT_W'(era_cnt_r)) && (TCNT_W'(t) < tgt_cnt);
    end
  end

  assign lanes = computed_r | resid_lanes;

  // Groups with a valid lane, and the last of them
  always_comb begin
    last_active = '0;
    for (int g = 0; g < GROUPS; g++) begin
      active[g] = |lanes[g*LANES+:LANES];
      if (active[g]) begin
        last_active = RS_GRP_W'(g);
      end
    end
  end

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  assign var_take = i_var_rsp_valid && (var_out_r != '0);
  assign m_take = i_m_rsp_valid && (m_out_r != '0);
  assign err_now = err_r || (var_take && i_var_rsp_ecc) || (m_take && i_m_rsp.ecc_error);
  assign stop = err_now || abort_r;
  assign walk_end = (CNT_W'(wk_rsp_r) == i_job.n);
  assign column_in = m_take && (rsp_grp_r == last_grp);

  // After the last column of a stripe, and after its stores and TESTs
  assign fetched_state = (era_cnt_r != '0) ? RS_STORE : RS_TEST;
  assign stripe_state = (last_stripe || drain) ? RS_END : RS_READ;

  always_comb begin
    state_nxt   = state_r;
    seg_step    = 1'b0;
    grp_step    = 1'b0;
    grp_clear   = 1'b0;
    tgt_step    = 1'b0;
    fed         = 1'b0;
    stripe_done = 1'b0;
    unique case (state_r)
      RS_IDLE: begin
        if (i_start) begin
          state_nxt = RS_WALK;
        end
      end

      RS_WALK: begin
        if (stop) begin
          state_nxt = RS_END;
        end else if (walk_end) begin
          if (phase_r == PH_COMMIT) begin
            state_nxt = (era_cnt_r != '0) ? RS_STORE : RS_END;
          end else if (lanes != '0) begin
            state_nxt = RS_READ;
          end else begin
            state_nxt = RS_END;
          end
        end
      end

      // erased segments are passed over, one a cycle
      RS_READ: begin
        if (stop || drain) begin
          state_nxt = RS_END;
        end else if (!erased_r[seg_r]) begin
          if (grp_r == last_grp) begin
            grp_clear = 1'b1;
            state_nxt = RS_WAIT;
          end else begin
            grp_step = 1'b1;
          end
        end else if (!last_seg) begin
          seg_step = 1'b1;
        end else if (halt_r) begin
          stripe_done = 1'b1;
          state_nxt   = stripe_state;
        end else begin
          state_nxt = first_r ? RS_CLEAR : fetched_state;
        end
      end

      RS_WAIT: begin
        if (stop || drain) begin
          state_nxt = RS_END;
        end else if (column_in) begin
          if (nonzero_r || ((rsp_lanes & i_m_rsp.coef) != '0)) begin
            state_nxt = RS_FETCH;
          end else if (!last_seg) begin
            seg_step  = 1'b1;
            state_nxt = RS_READ;
          end else if (halt_r) begin
            stripe_done = 1'b1;
            state_nxt   = stripe_state;
          end else begin
            state_nxt = first_r ? RS_CLEAR : fetched_state;
          end
        end
      end

      // A chain in progress is finished after a failed check, and a chain
      // not yet begun becomes one read without a lane.
      RS_FETCH: begin
        if (drain && (grp_r == '0)) begin
          state_nxt = RS_END;
        end else if (req_free && (bare || (grp_r == last_active))) begin
          grp_clear = 1'b1;
          fed       = 1'b1;
          if (drain) begin
            state_nxt = RS_END;
          end else if (!last_seg) begin
            seg_step  = 1'b1;
            state_nxt = RS_READ;
          end else if (halt_r) begin
            stripe_done = 1'b1;
            state_nxt   = stripe_state;
          end else begin
            state_nxt = fetched_state;
          end
        end else if (req_free) begin
          grp_step = 1'b1;
        end
      end

      RS_CLEAR: begin
        if (halt_r && (grp_r == '0)) begin
          stripe_done = 1'b1;
          state_nxt   = stripe_state;
        end else if (req_free && (grp_r == last_active)) begin
          grp_clear = 1'b1;
          fed       = 1'b1;
          if (halt_r) begin
            stripe_done = 1'b1;
            state_nxt   = stripe_state;
          end else begin
            state_nxt = fetched_state;
          end
        end else if (req_free) begin
          grp_step = 1'b1;
        end
      end

      RS_STORE: begin
        if (halt_r) begin
          stripe_done = 1'b1;
          state_nxt   = stripe_state;
        end else if (req_free) begin
          tgt_step = 1'b1;
          if (tgt_r == last_tgt) begin
            if (phase_r == PH_COMMIT) begin
              state_nxt = RS_END;
            end else if (resid_r != '0) begin
              state_nxt = RS_TEST;
            end else begin
              stripe_done = 1'b1;
              state_nxt   = stripe_state;
            end
          end
        end
      end

      // TESTs that have begun are finished after a failed check, because the
      // failure may be one of their own
      RS_TEST: begin
        if (halt_r && !keep_r) begin
          stripe_done = 1'b1;
          state_nxt   = stripe_state;
        end else if (req_free) begin
          tgt_step = 1'b1;
          if (tgt_r == last_test) begin
            stripe_done = 1'b1;
            state_nxt   = stripe_state;
          end
        end
      end

      // END once every read of the program has returned
      RS_END: begin
        if (req_free && (var_out_r == '0) && (m_out_r == '0)) begin
          state_nxt = RS_IDLE;
        end
      end

      default: begin
        state_nxt = RS_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RS_IDLE;
      phase_r <= PH_DATA;
      err_r   <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (i_start) begin
        phase_r <= i_phase;
        err_r   <= 1'b0;
        abort_r <= 1'b0;
      end else begin
        err_r   <= err_r || err_now;
        abort_r <= abort_r || (i_abort && (state_r != RS_IDLE));
      end
    end
  end

  // ==========================================================================
  // Residual checks and the early end
  // ==========================================================================

  assign drain = halt_r && !i_job.flags.trailers;
  assign bare  = halt_r && (grp_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resid_r <= '0;
      halt_r  <= 1'b0;
      keep_r  <= 1'b0;
    end else if (i_start) begin
      resid_r <= (i_job.flags.check && (i_phase == PH_DATA)) ? i_rs_residual : '0;
      halt_r  <= 1'b0;
      keep_r  <= 1'b0;
    end else begin
      if (i_check_failed && !halt_r && (state_r != RS_IDLE)) begin
        halt_r <= 1'b1;
        keep_r <= (state_r == RS_TEST);
      end else if (stripe_done) begin
        keep_r <= 1'b0;
      end
    end
  end

  assign o_err = err_r;

  // ==========================================================================
  // Variable walk
  // ==========================================================================

  // Responses are taken only while reads of this unit are out, because the
  // port is shared with the RS structure phase.
  assign var_issue = (state_r == RS_WALK) && !stop && (CNT_W'(wk_next_r) != i_job.n)
                     && (!var_req_valid_r || i_var_req_ready)
                     && (var_out_r != CREDIT_W'(PORT_CREDITS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      var_req_valid_r <= 1'b0;
      var_req_r       <= '0;
      var_out_r       <= '0;
      wk_next_r       <= '0;
      wk_rsp_r        <= '0;
      era_cnt_r       <= '0;
      erased_r        <= '0;
      computed_r      <= '0;
      written_r       <= '0;
    end else begin
      var_out_r <= var_out_r + CREDIT_W'(var_issue) - CREDIT_W'(var_take);
      if (var_issue) begin
        var_req_valid_r <= 1'b1;
        var_req_r       <= IDX_W'(wk_next_r);
        wk_next_r       <= wk_next_r + 1'b1;
      end else if (i_var_req_ready) begin
        var_req_valid_r <= 1'b0;
      end
      if (i_start) begin
        wk_next_r  <= '0;
        wk_rsp_r   <= '0;
        era_cnt_r  <= '0;
        erased_r   <= '0;
        computed_r <= '0;
        written_r  <= '0;
      end else if (var_take) begin
        wk_rsp_r <= wk_rsp_r + 1'b1;
        if (i_var_rsp.erased) begin
          erased_r[wk_rsp_r[RS_COL_W-1:0]] <= 1'b1;
          era_cnt_r                        <= era_cnt_r + 1'b1;
        end
        if (i_var_rsp.erased && (era_cnt_r < ERA_W'(RS_R_MAX))) begin
          written_r[era_cnt_r[TGT_W-1:0]] <= (CNT_W'(wk_rsp_r) < i_job.k) || parity_wanted;
          computed_r[era_cnt_r[TGT_W-1:0]] <= (CNT_W'(wk_rsp_r) < i_job.k) || parity_wanted
                                              || i_job.flags.trailers;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (var_take && i_var_rsp.erased && (era_cnt_r < ERA_W'(RS_R_MAX))) begin
      tgt_seg_r[era_cnt_r[TGT_W-1:0]] <= wk_rsp_r[RS_COL_W-1:0];
    end
  end

  assign o_var_req_valid = var_req_valid_r && i_rst_n;
  assign o_var_req       = var_req_r;

  // ==========================================================================
  // Recovery matrix column
  // ==========================================================================

  assign m_issue         = (state_r == RS_READ) && !stop && !erased_r[seg_r];

  // Lanes of the responding group whose targets are computed
  always_comb begin
    rsp_mask  = lanes[rsp_grp_r*LANES+:LANES];
    rsp_lanes = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      rsp_lanes[lane*GF_W+:GF_W] = {GF_W{rsp_mask[lane]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_req_valid_r <= 1'b0;
      m_req_r       <= '0;
      m_out_r       <= '0;
      rsp_grp_r     <= '0;
      nonzero_r     <= 1'b0;
    end else begin
      m_req_valid_r <= m_issue;
      m_req_r       <= '{column: seg_r, group: grp_r};
      m_out_r       <= m_out_r + (RS_GRP_W + 1)'(m_issue) - (RS_GRP_W + 1)'(m_take);
      if (i_start || column_in) begin
        rsp_grp_r <= '0;
        nonzero_r <= 1'b0;
      end else if (m_take) begin
        rsp_grp_r <= rsp_grp_r + 1'b1;
        nonzero_r <= nonzero_r || ((rsp_lanes & i_m_rsp.coef) != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (m_take) begin
      words_r[rsp_grp_r] <= i_m_rsp.coef;
    end
  end

  assign o_m_req_valid = m_req_valid_r && i_rst_n;
  assign o_m_req       = m_req_r;

  // ==========================================================================
  // Program position
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stripe_r <= '0;
      seg_r    <= '0;
      grp_r    <= '0;
      tgt_r    <= '0;
      first_r  <= 1'b0;
    end else if (state_r == RS_WALK) begin
      stripe_r <= '0;
      seg_r    <= '0;
      grp_r    <= '0;
      tgt_r    <= '0;
      first_r  <= 1'b1;
    end else if (stripe_done) begin
      stripe_r <= stripe_r + 1'b1;
      seg_r    <= '0;
      grp_r    <= '0;
      tgt_r    <= '0;
      first_r  <= 1'b1;
    end else begin
      if (seg_step) begin
        seg_r <= seg_r + 1'b1;
      end
      if (grp_clear) begin
        grp_r <= '0;
      end else if (grp_step) begin
        grp_r <= grp_r + 1'b1;
      end
      if (tgt_step) begin
        tgt_r <= tgt_r + 1'b1;
      end
      if (fed) begin
        first_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Operation templates
  // ==========================================================================

  always_comb begin
    op_blank             = '0;

    // one group of the chain of a received segment
    op_fetch             = op_blank;
    op_fetch.kind        = XOP_FETCH;
    op_fetch.base        = BASE_BLOCK;
    op_fetch.index       = IDX_W'(seg_r);
    op_fetch.offset      = stripe_offset;
    op_fetch.beats       = stripe_beats;
    op_fetch.seg         = IDX_W'(seg_r);
    op_fetch.stripe      = stripe_r;
    op_fetch.crc         = i_job.flags.trailers;
    op_fetch.last_stripe = last_stripe;
    op_fetch.chain       = (grp_r != last_active);

    // the same group cleared, for a stripe that no segment feeds
    op_clear             = op_blank;
    op_clear.kind        = XOP_SLOT;
    op_clear.beats       = stripe_beats;
    op_clear.stripe      = stripe_r;
    op_clear.chain       = (grp_r != last_active);
    op_clear.src_slot    = SLOT_W'({grp_r, 2'b00});

    for (int lane = 0; lane < LANES; lane++) begin
      op_fetch.grp.valid[lane] = lanes[grp_r*LANES+lane];
      op_fetch.grp.load[lane]  = lanes[grp_r*LANES+lane] && first_r;
      op_fetch.grp.slot[lane]  = SLOT_W'({grp_r, 2'(lane)});
      op_fetch.grp.coef[lane]  = words_r[grp_r][lane*GF_W+:GF_W];
      op_clear.grp.valid[lane] = lanes[grp_r*LANES+lane];
      op_clear.grp.load[lane]  = lanes[grp_r*LANES+lane];
      op_clear.grp.slot[lane]  = SLOT_W'({grp_r, 2'(lane)});
    end

    // first read of a segment after a failed check, applied to no slot
    op_bare              = op_fetch;
    op_bare.chain        = 1'b0;
    op_bare.grp.valid    = '0;
    op_bare.grp.load     = '0;
    op_bare.grp.coef     = '0;

    // target to its final home
    op_store             = op_blank;
    op_store.kind        = XOP_STORE;
    op_store.offset      = stripe_offset;
    op_store.beats       = stripe_beats;
    op_store.seg         = IDX_W'(tgt_seg_r[tgt_r]);
    op_store.stripe      = stripe_r;
    op_store.last_stripe = last_stripe;
    op_store.src_slot    = SLOT_W'(tgt_r);
    if (scratch_home) begin
      op_store.base  = BASE_SCRATCH;
      op_store.index = IDX_W'(tgt_r);
    end else begin
      op_store.base  = BASE_BLOCK;
      op_store.index = IDX_W'(tgt_seg_r[tgt_r]);
    end

    // residual slot tested for zero, as check q
    op_test             = op_blank;
    op_test.kind        = XOP_TEST;
    op_test.beats       = stripe_beats;
    op_test.seg         = IDX_W'(tgt_r - TGT_W'(era_cnt_r));
    op_test.stripe      = stripe_r;
    op_test.last_stripe = last_stripe;
    op_test.src_slot    = SLOT_W'(tgt_r);

    // commit copy from scratch to the segment
    op_copy             = op_blank;
    op_copy.kind        = XOP_COPY;
    op_copy.base        = BASE_SCRATCH;
    op_copy.index       = IDX_W'(tgt_r);
    op_copy.dest_index  = IDX_W'(tgt_seg_r[tgt_r]);
    op_copy.beats       = i_seg_beats;
    op_copy.seg         = IDX_W'(tgt_seg_r[tgt_r]);

    op_end              = op_blank;
    op_end.kind         = XOP_END;
  end

  always_comb begin
    emit    = 1'b0;
    emit_op = op_end;
    unique case (state_r)
      RS_FETCH: begin
        if (bare) begin
          emit    = !drain;
          emit_op = op_bare;
        end else begin
          emit    = active[grp_r];
          emit_op = op_fetch;
        end
      end
      RS_CLEAR: begin
        emit    = active[grp_r] && !bare;
        emit_op = op_clear;
      end
      RS_STORE: begin
        if (phase_r == PH_COMMIT) begin
          emit    = written_r[tgt_r];
          emit_op = op_copy;
        end else begin
          emit    = computed_r[tgt_r] && !halt_r;
          emit_op = op_store;
        end
      end
      RS_TEST: begin
        emit    = !halt_r || keep_r;
        emit_op = op_test;
      end
      RS_END: begin
        emit = (var_out_r == '0) && (m_out_r == '0);
      end
      default: begin
      end
    endcase

    // A stop keeps the groups of a chain already begun, because pen_xeng
    // takes every operation up to the chain's last group as one unit. An END
    // inside the chain would be taken as one of its groups.
    if ((err_r || abort_r) && (state_r != RS_END) && !chain_made_r) begin
      emit = 1'b0;
    end
  end

  // Chain flag of the last operation made
  assign made = req_free && emit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_made_r <= 1'b0;
    end else if (i_start) begin
      chain_made_r <= 1'b0;
    end else if (made) begin
      chain_made_r <= emit_op.chain;
    end
  end

  // ==========================================================================
  // Address pipeline
  // ==========================================================================

  assign out_advance = !out_valid_r || i_op_ready;
  assign sum_advance = !sum_valid_r || out_advance;
  assign mul_advance = !mul_valid_r || sum_advance;
  assign req_free    = !req_valid_r || mul_advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      mul_valid_r <= 1'b0;
      sum_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (req_free) begin
        req_valid_r <= emit;
      end
      if (mul_advance) begin
        mul_valid_r <= req_valid_r;
      end
      if (sum_advance) begin
        sum_valid_r <= mul_valid_r;
      end
      if (out_advance) begin
        out_valid_r <= sum_valid_r;
      end
    end
  end

  // Base of the operation, taken from the job
  always_comb begin
    unique case (req_r.base)
      BASE_BLOCK:   base_addr = i_job.block_base;
      BASE_SCRATCH: base_addr = i_job.scratch_base;
      default:      base_addr = '0;
    endcase
  end

  // Partial products of the segment index and the stride, with the bases
  always_ff @(posedge i_clk) begin
    if (req_free) begin
      req_r <= emit_op;
    end
    if (mul_advance) begin
      mul_r.op        <= req_r;
      mul_r.base      <= base_addr;
      mul_r.prod      <= partial_products(req_r.index, i_job.stride);
      mul_r.dest_base <= (req_r.kind == XOP_COPY) ? i_job.block_base : '0;
      mul_r.dest_prod <= partial_products(req_r.dest_index, i_job.stride);
    end
  end

  assign addr_terms = {mul_r.base, ADDR_W'(mul_r.op.offset), place_parts(mul_r.prod)};
  assign dest_terms = {mul_r.dest_base, ADDR_W'(0), place_parts(mul_r.dest_prod)};

  // The low half of each address is summed in a stage of its own and the high
  // half in the last stage, so that no carry chain spans the address. With
  // the whole sum in the last stage, synthesis built a 40-bit chain there,
  // which missed 12.5 ns in the netlist of pen_top. An operation therefore
  // reaches the port four cycles after it is made.
  assign addr_split = split_sum(addr_terms);
  assign dest_split = split_sum(dest_terms);

  always_ff @(posedge i_clk) begin
    if (sum_advance) begin
      sum_r.op   <= mul_r.op;
      sum_r.addr <= addr_split;
      sum_r.dest <= dest_split;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_advance) begin
      out_r.kind        <= sum_r.op.kind;
      out_r.addr        <= join_sum(sum_r.addr);
      out_r.dest        <= join_sum(sum_r.dest);
      out_r.beats       <= sum_r.op.beats;
      out_r.seg         <= sum_r.op.seg;
      out_r.stripe      <= sum_r.op.stripe;
      out_r.crc         <= sum_r.op.crc;
      out_r.last_stripe <= sum_r.op.last_stripe;
      out_r.chain       <= sum_r.op.chain;
      out_r.src_slot    <= sum_r.op.src_slot;
      out_r.grp         <= sum_r.op.grp;
      out_r.imm         <= sum_r.op.imm;
    end
  end

  assign o_op_valid = out_valid_r && i_rst_n;
  assign o_op       = out_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic accept;
  logic op_hold;
  logic var_hold;
  logic chain_open_r;

  assign accept   = o_op_valid && i_op_ready;
  assign op_hold  = o_op_valid && !i_op_ready;
  assign var_hold = o_var_req_valid && !i_var_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      chain_open_r <= 1'b0;
    end else if (accept) begin
      chain_open_r <= o_op.chain;
    end
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == RS_IDLE);

  a_op_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_hold |=> o_op_valid && $stable(o_op));

  a_var_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) var_hold |=> o_var_req_valid && $stable(
      o_var_req
  ));

  a_var_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) var_out_r <= CREDIT_W'(PORT_CREDITS));

  a_m_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_out_r <= (RS_GRP_W + 1)'(GROUPS));

  a_ordinal_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    var_take && !i_var_rsp_ecc && i_var_rsp.erased |-> i_var_rsp.ordinal == ORD_W'(era_cnt_r));

  a_targets_within_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    var_take && !i_var_rsp_ecc && i_var_rsp.erased |-> era_cnt_r < ERA_W'(RS_R_MAX));

  a_lanes_on_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && (o_op.kind inside {XOP_FETCH, XOP_SLOT}) |->
      (o_op.grp.slot[1][1:0] == 2'd1) && (o_op.grp.slot[3][1:0] == 2'd3));

  a_chain_same_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && chain_open_r |-> o_op.kind inside {XOP_FETCH, XOP_SLOT});

  a_targets_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == RS_READ |-> tgt_cnt <= TCNT_W'(RS_R_MAX));

  a_residual_check_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != RS_IDLE) && (resid_r != '0) |-> i_job.flags.check && (phase_r == PH_DATA));

  a_test_check_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && (emit_op.kind == XOP_TEST) |-> resid_r != '0);

  a_halt_check_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != RS_IDLE) && halt_r |-> i_job.flags.check && (phase_r == PH_DATA));

  a_no_store_after_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && halt_r |-> emit_op.kind != XOP_STORE);

  a_test_after_halt_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && halt_r && (emit_op.kind == XOP_TEST) |-> keep_r);

  a_drain_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && drain && (grp_r == '0) |-> emit_op.kind inside {XOP_END, XOP_TEST});

  a_stop_closes_chain_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && (err_r || abort_r) |-> (emit_op.kind == XOP_END) || chain_made_r);

  a_end_after_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && (emit_op.kind == XOP_END) |-> !chain_made_r);

  a_bare_read_after_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && (o_op.kind == XOP_FETCH) && (o_op.grp.valid == '0) |-> o_op.crc && !o_op.chain);

  // The split sums against whole products
  logic [ADDR_W-1:0] addr_whole;
  logic [ADDR_W-1:0] dest_whole;

  assign addr_sum = join_sum(addr_split);
  assign dest_sum = join_sum(dest_split);

  assign addr_whole = mul_r.base + ADDR_W'(mul_r.op.offset)
                      + ADDR_W'(PROD_W'(mul_r.op.index) * PROD_W'(i_job.stride));
  assign dest_whole = mul_r.dest_base + ADDR_W'(PROD_W'(mul_r.op.dest_index) * PROD_W'(i_job.stride));

  a_addr_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid_r |-> addr_sum == addr_whole);

  a_dest_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid_r |-> dest_sum == dest_whole);

  // The sum stage holds its operation while the last stage is stalled
  a_sum_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sum_valid_r && !out_advance |=> sum_valid_r && $stable(
      sum_r
  ));

  // Only a COPY has a destination, so the others sum to zero there
  a_dest_copy_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid_r && (req_r.kind != XOP_COPY) |-> req_r.dest_index == '0);

  a_end_closes_chains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && (o_op.kind == XOP_END) |-> !chain_open_r);

endmodule
