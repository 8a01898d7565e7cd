// ============================================================================
// pen_sched_walk.sv : record and elimination walks of the scheduler
// ============================================================================

module pen_sched_walk
  import pen_pkg::*;
  import pen_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job control
    // Only the profile, n and flags of the job are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t                     i_job,
    input peel_sum_t                i_peel_sum,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     i_start,
    input phase_e                   i_phase,
    input logic                     i_walk_record,
    input logic                     i_stop,
    input logic      [STRIPE_W-1:0] i_last_stripe,

    // Failed residual check of a CHECK job
    input logic                i_halt,
    input logic                i_keep_valid,
    input logic [STRIPE_W-1:0] i_keep_stripe,

    // Record reads
    output logic             o_rec_req_valid,
    output logic [REC_W-1:0] o_rec_req,
    input  logic             i_rec_req_ready,
    input  logic             i_rec_rsp_valid,
    input  rec_t             i_rec_rsp,
    input  logic             i_rec_rsp_ecc,

    // Elimination result queries
    output logic                    o_dq_valid,
    output logic        [COL_W-1:0] o_dq_index,
    input  logic                    i_dq_rsp_valid,
    input  dense_info_t             i_dq_rsp,

    // Row list requests
    output logic    o_row_req_valid,
    output lk_req_t o_row_req,
    input  logic    i_row_req_ready,

    // Items
    output logic  o_item_valid,
    output item_t o_item,
    input  logic  i_item_pop,
    output logic  o_idle
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // walk bounds of the phase
  logic                          commit_r;
  logic        [        REC_W:0] rec_len_r;
  logic        [      REC_W-1:0] rec_first_r;
  logic        [      REC_W-1:0] resid_first_r;
  logic        [      REC_W-1:0] resid_last_r;
  logic        [    INACT_W-1:0] cols_r;
  logic        [    INACT_W-1:0] rank_r;
  logic        [      WALKS-1:0] present_r;
  logic        [      WALKS-1:0] present_new;
  logic        [      WALKS-1:0] live;
  logic                          dense_new;
  logic                          halt_end;
  logic                          halt_drain;

  // sequencer
  logic                          sq_active_r;
  logic                          sq_active_nxt;
  walk_e                         sq_walk_r;
  walk_e                         sq_walk_nxt;
  logic        [      REC_W-1:0] sq_index_r;
  logic        [      REC_W-1:0] sq_index_nxt;
  logic        [   STRIPE_W-1:0] sq_stripe_r;
  logic        [   STRIPE_W-1:0] sq_stripe_nxt;
  logic        [      REC_W-1:0] sq_last_index;
  logic                          sq_rec;
  logic                          sq_hold;
  logic                          sq_skip;
  logic                          sq_advance;
  logic                          sq_step;
  logic        [      WALKS-1:0] later;
  walk_e                         later_walk;
  walk_e                         first_walk;
  walk_e                         start_walk;
  logic        [      REC_W-1:0] later_index;
  logic        [      REC_W-1:0] first_index;
  logic        [      REC_W-1:0] start_index;

  // record reads
  logic                          rec_issue;
  logic                          rec_req_valid_r;
  logic        [      REC_W-1:0] rec_req_r;
  logic        [   CREDIT_W-1:0] rec_inflight_r;
  rec_entry_t                    rec_fifo_in;
  rec_entry_t                    rec_head;
  logic                          rec_valid;
  logic                          rec_pop;

  // elimination queries
  logic                          dq_issue;
  logic                          dq_valid_r;
  logic                          dq_wait_r;
  logic                          dq_take;
  logic        [      COL_W-1:0] dq_index_r;
  logic        [DQ_CREDIT_W-1:0] dq_inflight_r;
  // the determined bit is for the structure phase only
  /* verilator lint_off UNUSEDSIGNAL */
  dense_info_t                   dq_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          dq_valid;
  logic                          dq_pop;

  // request tags
  req_tag_t                      tag_in;
  req_tag_t                      tag_head;
  logic                          tag_valid;
  logic                          tag_empty;
  logic                          tag_full;
  logic                          tag_pop;

  // entry walk
  logic                          head_rec;
  logic                          head_ready;
  logic                          head_drop;
  logic                          end_armed_r;
  logic                          end_armed_nxt;
  logic                          bm_active_r;
  logic                          bm_active_nxt;
  logic        [      IDX_W-1:0] bm_var_r;
  logic        [      IDX_W-1:0] bm_var_nxt;
  logic                          row_free;
  logic                          row_req_valid_nxt;
  lk_req_t                       row_req_nxt;
  logic                          row_req_valid_r;
  lk_req_t                       row_req_r;
  logic                          item_push;
  item_t                         item_in;
  logic                          item_full;
  logic                          item_empty;

  // ==========================================================================
  // Walk bounds
  // ==========================================================================

  // The dense step and pass 2 run only after an inactivation within capacity
  assign dense_new = (i_peel_sum.inactivations != '0) && !i_peel_sum.cap_inact;

  always_comb begin
    present_new = '0;
    if (i_walk_record) begin
      present_new[WALK_PASS1] = (i_peel_sum.rec_len != '0);
      present_new[WALK_COL]   = dense_new;
      if (i_phase == PH_DATA) begin
        present_new[WALK_SYND]  = dense_new && (i_peel_sum.rank != '0);
        present_new[WALK_PASS2] = dense_new && (i_peel_sum.rec_first != i_peel_sum.rec_len);
        present_new[WALK_RESID] = i_job.flags.check && (i_peel_sum.residual != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r      <= 1'b0;
      rec_len_r     <= '0;
      rec_first_r   <= '0;
      resid_first_r <= '0;
      resid_last_r  <= '0;
      cols_r        <= '0;
      rank_r        <= '0;
      present_r     <= '0;
    end else if (i_start) begin
      commit_r      <= (i_phase == PH_COMMIT);
      rec_len_r     <= i_peel_sum.rec_len;
      rec_first_r   <= REC_W'(i_peel_sum.rec_first);
      // the record and the residual list together never exceed m words
      resid_first_r <= REC_W'(i_peel_sum.rec_len);
      resid_last_r  <= REC_W'(i_peel_sum.rec_len + i_peel_sum.residual - 1'b1);
      cols_r        <= i_peel_sum.inactivations;
      rank_r        <= i_peel_sum.rank;
      present_r     <= present_new;
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  // After a failed residual check, a program without trailers stops once the
  // residual walk of the failing stripe is issued. With trailers it reads on
  // for the first reads of the received segments and skips the columns and
  // pass 2, whose rows repeat those of pass 1 in the same stripe.
  assign halt_end   = i_halt && !i_job.flags.trailers;
  assign halt_drain = i_halt && i_job.flags.trailers;

  always_comb begin
    live = present_r;
    if (halt_drain) begin
      live[WALK_COL]   = 1'b0;
      live[WALK_PASS2] = 1'b0;
    end
  end

  // Lowest live walk, and the lowest after the current one
  always_comb begin
    later      = live & ~((WALKS'(2) << sq_walk_r) - 1'b1);
    later_walk = WALK_RESID;
    first_walk = WALK_RESID;
    start_walk = WALK_RESID;
    for (int walk = WALKS - 1; walk >= 0; walk--) begin
      if (later[walk]) begin
        later_walk = walk_e'(walk);
      end
      if (live[walk]) begin
        first_walk = walk_e'(walk);
      end
      if (present_new[walk]) begin
        start_walk = walk_e'(walk);
      end
    end
  end

  // First index of each walk
  always_comb begin
    unique case (later_walk)
      WALK_PASS2: later_index = rec_first_r;
      WALK_RESID: later_index = resid_first_r;
      default:    later_index = '0;
    endcase
    unique case (first_walk)
      WALK_PASS2: first_index = rec_first_r;
      WALK_RESID: first_index = resid_first_r;
      default:    first_index = '0;
    endcase
    unique case (start_walk)
      WALK_PASS2: start_index = REC_W'(i_peel_sum.rec_first);
      WALK_RESID: start_index = REC_W'(i_peel_sum.rec_len);
      default:    start_index = '0;
    endcase
  end

  always_comb begin
    unique case (sq_walk_r)
      WALK_PASS1, WALK_PASS2: sq_last_index = REC_W'(rec_len_r - 1'b1);
      WALK_SYND:              sq_last_index = REC_W'(rank_r - 1'b1);
      WALK_RESID:             sq_last_index = resid_last_r;
      default:                sq_last_index = REC_W'(cols_r - 1'b1);
    endcase
  end

  assign sq_rec  = (sq_walk_r == WALK_PASS1) || (sq_walk_r == WALK_PASS2)
                   || (sq_walk_r == WALK_RESID);
  assign sq_hold = halt_end && !(i_keep_valid && (sq_walk_r == WALK_RESID)
                                 && (sq_stripe_r == i_keep_stripe));
  assign sq_skip = sq_active_r && !i_stop && halt_drain
                   && ((sq_walk_r == WALK_COL) || (sq_walk_r == WALK_PASS2));
  assign rec_issue  = sq_active_r && !i_stop && !sq_hold && !sq_skip && sq_rec && !tag_full
                      && (!rec_req_valid_r || i_rec_req_ready)
                      && (rec_inflight_r < CREDIT_W'(PORT_CREDITS));
  assign dq_issue   = sq_active_r && !i_stop && !sq_hold && !sq_skip && !sq_rec && !tag_full
                      && (dq_inflight_r < DQ_CREDIT_W'(DQ_CREDITS));
  assign sq_advance = rec_issue || dq_issue;
  assign sq_step = sq_advance || sq_skip;

  always_comb begin
    sq_active_nxt = sq_active_r;
    sq_walk_nxt   = sq_walk_r;
    sq_index_nxt  = sq_index_r;
    sq_stripe_nxt = sq_stripe_r;

    if (sq_step) begin
      if (!sq_skip && (sq_index_r != sq_last_index)) begin
        sq_index_nxt = sq_index_r + 1'b1;
      end else if (later != '0) begin
        sq_walk_nxt  = later_walk;
        sq_index_nxt = later_index;
      end else if (!commit_r && (sq_stripe_r != i_last_stripe)) begin
        sq_walk_nxt   = first_walk;
        sq_index_nxt  = first_index;
        sq_stripe_nxt = sq_stripe_r + 1'b1;
      end else begin
        sq_active_nxt = 1'b0;
      end
    end
    if (i_stop || sq_hold) begin
      sq_active_nxt = 1'b0;
    end

    if (i_start) begin
      sq_active_nxt = (i_phase != PH_BITMAP) && (present_new != '0);
      sq_walk_nxt   = start_walk;
      sq_index_nxt  = start_index;
      sq_stripe_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_active_r <= 1'b0;
      sq_walk_r   <= WALK_PASS1;
      sq_index_r  <= '0;
      sq_stripe_r <= '0;
    end else begin
      sq_active_r <= sq_active_nxt;
      sq_walk_r   <= sq_walk_nxt;
      sq_index_r  <= sq_index_nxt;
      sq_stripe_r <= sq_stripe_nxt;
    end
  end

  assign tag_in.walk   = sq_walk_r;
  assign tag_in.index  = sq_index_r;
  assign tag_in.stripe = sq_stripe_r;

  pen_fifo #(
      .WIDTH($bits(req_tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (sq_advance),
      .i_data (tag_in),
      .i_pop  (tag_pop),
      .o_valid(tag_valid),
      .o_data (tag_head),
      .o_empty(tag_empty),
      .o_full (tag_full),
      .o_free ()
  );

  // ==========================================================================
  // Record reads
  // ==========================================================================

  // Credits are returned when the walk takes the response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_req_valid_r <= 1'b0;
      rec_req_r       <= '0;
      rec_inflight_r  <= '0;
    end else begin
      rec_req_valid_r <= rec_issue || (rec_req_valid_r && !i_rec_req_ready);
      if (rec_issue) begin
        rec_req_r <= sq_index_r;
      end
      rec_inflight_r <= rec_inflight_r + CREDIT_W'(rec_issue) - CREDIT_W'(rec_pop);
    end
  end

  assign o_rec_req_valid = rec_req_valid_r && i_rst_n;
  assign o_rec_req       = rec_req_r;

  assign rec_fifo_in.ecc = i_rec_rsp_ecc;
  assign rec_fifo_in.rec = i_rec_rsp;

  pen_fifo #(
      .WIDTH($bits(rec_entry_t)),
      .DEPTH(PORT_CREDITS)
  ) u_rec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (i_rec_rsp_valid),
      .i_data (rec_fifo_in),
      .i_pop  (rec_pop),
      .o_valid(rec_valid),
      .o_data (rec_head),
      .o_empty(),
      .o_full (),
      .o_free ()
  );

  // ==========================================================================
  // Elimination queries
  // ==========================================================================

  // The response port is shared with the structure phase, so only the
  // response in the cycle after a query of this walk is taken
  assign dq_take = i_dq_rsp_valid && dq_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dq_valid_r    <= 1'b0;
      dq_wait_r     <= 1'b0;
      dq_index_r    <= '0;
      dq_inflight_r <= '0;
    end else begin
      dq_valid_r <= dq_issue;
      dq_wait_r  <= dq_valid_r;
      if (dq_issue) begin
        dq_index_r <= COL_W'(sq_index_r);
      end
      dq_inflight_r <= dq_inflight_r + DQ_CREDIT_W'(dq_issue) - DQ_CREDIT_W'(dq_pop);
    end
  end

  assign o_dq_valid = dq_valid_r && i_rst_n;
  assign o_dq_index = dq_index_r;

  pen_fifo #(
      .WIDTH($bits(dense_info_t)),
      .DEPTH(DQ_CREDITS)
  ) u_dq_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (dq_take),
      .i_data (i_dq_rsp),
      .i_pop  (dq_pop),
      .o_valid(dq_valid),
      .o_data (dq_head),
      .o_empty(),
      .o_full (),
      .o_free ()
  );

  // ==========================================================================
  // Entry walk
  // ==========================================================================

  // After a stop or an uncorrectable record word, responses are taken and
  // dropped until every request has returned, and then END is queued.
  assign row_free = !row_req_valid_r || i_row_req_ready;
  assign head_rec = (tag_head.walk == WALK_PASS1) || (tag_head.walk == WALK_PASS2)
                    || (tag_head.walk == WALK_RESID);
  assign head_ready = tag_valid && (head_rec ? rec_valid : dq_valid);
  assign head_drop  = i_stop || (head_rec && rec_head.ecc)
                      || (!head_rec && (tag_head.walk == WALK_COL) && !dq_head.pivot);

  always_comb begin
    item_push         = 1'b0;
    item_in           = '0;
    item_in.stripe    = tag_head.stripe;
    item_in.entry     = tag_head.index;
    item_in.walk      = tag_head.walk;
    tag_pop           = 1'b0;
    row_req_valid_nxt = row_req_valid_r && !i_row_req_ready;
    row_req_nxt       = row_req_r;
    end_armed_nxt     = end_armed_r;
    bm_active_nxt     = bm_active_r;
    bm_var_nxt        = bm_var_r;

    if (bm_active_r) begin

      // every variable in index order, also after an uncorrectable word, so
      // that the whole bitmap is written
      if (!item_full) begin
        item_push         = 1'b1;
        item_in.kind      = ITEM_VAR;
        item_in.var_index = bm_var_r;
        if (bm_var_r == IDX_W'(i_job.n - 1'b1)) begin
          bm_active_nxt = 1'b0;
          end_armed_nxt = 1'b1;
        end else begin
          bm_var_nxt = bm_var_r + 1'b1;
        end
      end

    end else if (head_ready) begin
      if (head_drop) begin
        tag_pop = 1'b1;
      end else if (!item_full) begin
        unique case (tag_head.walk)
          WALK_PASS1, WALK_PASS2: begin
            item_in.var_index = rec_head.rec.var_index;
            if (commit_r) begin
              tag_pop      = 1'b1;
              item_push    = 1'b1;
              item_in.kind = ITEM_VAR;
            end else if (row_free) begin
              tag_pop           = 1'b1;
              item_push         = 1'b1;
              item_in.kind      = ITEM_ENTRY;
              row_req_valid_nxt = 1'b1;
              row_req_nxt.slot  = i_job.profile;
              row_req_nxt.index = rec_head.rec.chk_index;
            end
          end
          WALK_RESID: begin
            if (row_free) begin
              tag_pop           = 1'b1;
              item_push         = 1'b1;
              item_in.kind      = ITEM_ENTRY;
              item_in.var_index = rec_head.rec.chk_index;
              row_req_valid_nxt = 1'b1;
              row_req_nxt.slot  = i_job.profile;
              row_req_nxt.index = rec_head.rec.chk_index;
            end
          end
          WALK_SYND: begin
            if (row_free) begin
              tag_pop           = 1'b1;
              item_push         = 1'b1;
              item_in.kind      = ITEM_ENTRY;
              row_req_valid_nxt = 1'b1;
              row_req_nxt.slot  = i_job.profile;
              row_req_nxt.index = dq_head.src_check;
            end
          end
          default: begin
            tag_pop           = 1'b1;
            item_push         = 1'b1;
            item_in.kind      = commit_r ? ITEM_VAR : ITEM_COL;
            item_in.var_index = dq_head.var_index;
            item_in.transform = dq_head.transform;
          end
        endcase
      end

    end else if (end_armed_r && !sq_active_r && tag_empty && !item_full) begin
      item_push     = 1'b1;
      item_in.kind  = ITEM_END;
      end_armed_nxt = 1'b0;
    end

    if (i_start) begin
      bm_var_nxt    = '0;
      bm_active_nxt = (i_phase == PH_BITMAP) && (i_job.n != '0);
      end_armed_nxt = !((i_phase == PH_BITMAP) && (i_job.n != '0));
    end
  end

  assign rec_pop = tag_pop && head_rec;
  assign dq_pop  = tag_pop && !head_rec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_armed_r     <= 1'b0;
      bm_active_r     <= 1'b0;
      bm_var_r        <= '0;
      row_req_valid_r <= 1'b0;
      row_req_r       <= '0;
    end else begin
      end_armed_r     <= end_armed_nxt;
      bm_active_r     <= bm_active_nxt;
      bm_var_r        <= bm_var_nxt;
      row_req_valid_r <= row_req_valid_nxt;
      row_req_r       <= row_req_nxt;
    end
  end

  assign o_row_req_valid = row_req_valid_r && i_rst_n;
  assign o_row_req       = row_req_r;

  pen_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (item_push),
      .i_data (item_in),
      .i_pop  (i_item_pop),
      .o_valid(o_item_valid),
      .o_data (o_item),
      .o_empty(item_empty),
      .o_full (item_full),
      .o_free ()
  );

  assign o_idle = !sq_active_r && tag_empty && item_empty && !rec_req_valid_r
                  && (rec_inflight_r == '0) && (dq_inflight_r == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic rec_hold;
  logic row_hold;

  assign rec_hold = o_rec_req_valid && !i_rec_req_ready;
  assign row_hold = o_row_req_valid && !i_row_req_ready;

  a_rec_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_hold |=> o_rec_req_valid && $stable(
      o_rec_req
  ));

  a_row_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_hold |=> o_row_req_valid && $stable(
      o_row_req
  ));

  a_rec_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_inflight_r <= CREDIT_W'(PORT_CREDITS));

  a_dq_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dq_inflight_r <= DQ_CREDIT_W'(DQ_CREDITS));

  a_dq_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dq_wait_r |-> i_dq_rsp_valid);

  a_dq_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dq_valid |-> INACT_W'(o_dq_index) < cols_r);

  a_pop_matches_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_pop |-> (head_rec ? rec_valid : dq_valid));

  a_resid_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_issue && sq_walk_r == WALK_RESID |-> sq_index_r >= resid_first_r
                                             && sq_index_r <= resid_last_r);

  a_resid_data_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sq_active_r && sq_walk_r == WALK_RESID |-> !commit_r && i_job.flags.check);

  a_drain_skips_pass2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sq_advance && halt_drain |-> sq_walk_r != WALK_COL && sq_walk_r != WALK_PASS2);

  a_end_after_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_push && item_in.kind == ITEM_END |-> tag_empty && !sq_active_r && !rec_req_valid_r);

endmodule
