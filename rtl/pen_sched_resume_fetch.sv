// ============================================================================
// pen_sched_resume_fetch.sv : list reads ahead of the RESUME program
// ============================================================================

module pen_sched_resume_fetch
  import pen_pkg::*;
  import pen_sched_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    // The reads use the source count and the list lengths only
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t                       i_job,
    input resume_sum_t                i_resume_sum,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       i_start,
    input phase_e                     i_phase,
    input logic                       i_stop,
    input logic        [STRIPE_W-1:0] i_last_stripe,
    input gf2_vec_t                   i_pivots,
    input gf2_vec_t                   i_pivots_held,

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

    // Transforms of the new pivot columns
    output logic                 o_dq_valid,
    output logic     [COL_W-1:0] o_dq_index,
    input  logic                 i_dq_rsp_valid,
    input  gf2_vec_t             i_dq_transform,

    // Vector reads
    output logic                  o_vr_valid,
    output logic     [IORD_W-1:0] o_vr_ordinal,
    input  logic                  i_vr_ready,
    input  logic                  i_vr_rsp_valid,
    input  gf2_vec_t              i_vr_rsp,
    input  logic                  i_vr_rsp_ecc,

    // Entries in program order, with the transform of a column and the
    // vector of a touched variable
    output logic      o_item_valid,
    output res_item_t o_item,
    input  logic      i_item_pop,
    output logic      o_transform_valid,
    output gf2_vec_t  o_transform,
    output logic      o_vec_valid,
    output res_vec_t  o_vec,
    output logic      o_quiet
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // list bounds
  logic                          commit_r;
  logic       [         REC_W:0] arrivals_r;
  logic       [         REC_W:0] list_end_r;

  // sequencer
  logic                          sq_active_r;
  logic                          sq_active_nxt;
  res_walk_e                     sq_walk_r;
  res_walk_e                     sq_walk_nxt;
  logic       [         REC_W:0] sq_index_r;
  logic       [         REC_W:0] sq_index_nxt;
  logic       [    STRIPE_W-1:0] sq_stripe_r;
  logic       [    STRIPE_W-1:0] sq_stripe_nxt;
  gf2_vec_t                      sq_cols_r;
  gf2_vec_t                      sq_cols_nxt;
  logic                          sq_first_r;
  logic                          sq_first_nxt;
  logic       [       COL_W-1:0] sq_col_low;
  logic                          room;
  logic                          rec_free;
  logic                          rec_issue;
  logic                          dq_issue;
  logic       [RES_CREDIT_W-1:0] inflight_r;

  // record, query and vector requests
  logic                          rec_req_valid_r;
  logic       [       REC_W-1:0] rec_req_r;
  logic                          dq_valid_r;
  logic                          dq_wait_r;
  logic       [       COL_W-1:0] dq_index_r;
  logic                          var_req_valid_r;
  logic       [       IDX_W-1:0] var_req_r;
  logic                          var_free;
  logic                          vr_req_valid_r;
  logic       [      IORD_W-1:0] vr_req_r;
  logic                          vr_free;

  // queues
  logic                          tag_push;
  res_tag_t                      tag_in;
  logic                          tag_valid;
  res_tag_t                      tag_head;
  logic                          tag_pop;
  logic                          tag_full;
  rec_entry_t                    rec_in;
  logic                          rec_valid;
  rec_entry_t                    rec_head;
  logic                          rec_full;
  logic                          entry_push;
  res_entry_t                    entry_in;
  logic                          entry_valid;
  res_entry_t                    entry_head;
  logic                          entry_full;
  var_entry_t                    var_in;
  logic                          var_valid;
  var_entry_t                    var_head;
  logic                          var_pop;
  logic                          var_full;
  logic                          item_push;
  res_item_t                     item_in;
  logic                          item_valid;
  res_item_t                     item_head;
  logic                          item_full;
  logic                          dqf_valid;
  gf2_vec_t                      dqf_head;
  logic                          dqf_full;
  res_vec_t                      vec_in;
  logic                          vec_valid;
  res_vec_t                      vec_head;
  logic                          vec_full;

  // stages between the queues
  logic                          tag_rec;
  logic                          entry_read;
  logic                          entry_go;
  logic                          item_vread;
  logic                          item_go;

  // ==========================================================================
  // List bounds
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r   <= 1'b0;
      arrivals_r <= '0;
      list_end_r <= '0;
    end else if (i_start) begin
      commit_r   <= (i_phase == PH_COMMIT);
      arrivals_r <= (REC_W + 1)'(i_resume_sum.arrivals);
      list_end_r <= (REC_W + 1)'(i_resume_sum.arrivals) + (REC_W + 1)'(i_resume_sum.touched);
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  assign room       = (inflight_r < RES_CREDIT_W'(RES_DEPTH)) && !tag_full;
  assign rec_free   = !rec_req_valid_r || i_rec_req_ready;

  assign sq_col_low = lowest_column(sq_cols_r);

  always_comb begin
    sq_active_nxt = sq_active_r;
    sq_walk_nxt   = sq_walk_r;
    sq_index_nxt  = sq_index_r;
    sq_stripe_nxt = sq_stripe_r;
    sq_cols_nxt   = sq_cols_r;
    sq_first_nxt  = sq_first_r;
    tag_push      = 1'b0;
    rec_issue     = 1'b0;
    dq_issue      = 1'b0;
    tag_in        = '0;
    tag_in.walk   = sq_walk_r;
    tag_in.first  = sq_first_r;
    tag_in.stripe = sq_stripe_r;
    tag_in.rank   = INACT_W'(sq_index_r);

    if (sq_active_r) begin
      if (i_stop && (sq_walk_r != RW_END)) begin
        sq_walk_nxt = RW_END;
      end else begin
        unique case (sq_walk_r)
          RW_SYND: begin
            if (sq_index_r < arrivals_r) begin
              if (room && rec_free) begin
                rec_issue    = 1'b1;
                tag_push     = 1'b1;
                sq_index_nxt = sq_index_r + 1'b1;
                sq_first_nxt = 1'b0;
              end
            end else begin
              sq_walk_nxt  = RW_COL;
              sq_index_nxt = '0;
            end
          end
          RW_COL: begin
            if (sq_cols_r != '0) begin
              if (room) begin
                dq_issue     = 1'b1;
                tag_push     = 1'b1;
                sq_cols_nxt  = sq_cols_r & (sq_cols_r - 1'b1);
                sq_index_nxt = sq_index_r + 1'b1;
                sq_first_nxt = 1'b0;
              end
            end else begin
              sq_walk_nxt  = RW_TOUCH;
              sq_index_nxt = arrivals_r;
            end
          end
          RW_TOUCH: begin
            if (sq_index_r < list_end_r) begin
              if (room && rec_free) begin
                rec_issue    = 1'b1;
                tag_push     = 1'b1;
                sq_index_nxt = sq_index_r + 1'b1;
                sq_first_nxt = 1'b0;
              end
            end else if (commit_r || (sq_stripe_r == i_last_stripe)) begin
              sq_walk_nxt = RW_END;
            end else begin
              sq_walk_nxt   = RW_SYND;
              sq_index_nxt  = '0;
              sq_stripe_nxt = sq_stripe_r + 1'b1;
              sq_cols_nxt   = i_pivots_held;
              sq_first_nxt  = 1'b1;
            end
          end
          default: begin
            if (room) begin
              tag_push      = 1'b1;
              sq_active_nxt = 1'b0;
            end
          end
        endcase
      end
    end

    if (i_start) begin
      sq_active_nxt = 1'b1;
      sq_stripe_nxt = '0;
      sq_first_nxt  = 1'b1;
      sq_cols_nxt   = i_pivots;
      if (i_phase == PH_COMMIT) begin
        sq_walk_nxt  = RW_TOUCH;
        sq_index_nxt = (REC_W + 1)'(i_resume_sum.arrivals);
      end else begin
        sq_walk_nxt  = RW_SYND;
        sq_index_nxt = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_active_r     <= 1'b0;
      sq_walk_r       <= RW_SYND;
      sq_index_r      <= '0;
      sq_stripe_r     <= '0;
      sq_cols_r       <= '0;
      sq_first_r      <= 1'b0;
      inflight_r      <= '0;
      rec_req_valid_r <= 1'b0;
      rec_req_r       <= '0;
      dq_valid_r      <= 1'b0;
      dq_wait_r       <= 1'b0;
      dq_index_r      <= '0;
    end else begin
      sq_active_r     <= sq_active_nxt;
      sq_walk_r       <= sq_walk_nxt;
      sq_index_r      <= sq_index_nxt;
      sq_stripe_r     <= sq_stripe_nxt;
      sq_cols_r       <= sq_cols_nxt;
      sq_first_r      <= sq_first_nxt;
      inflight_r      <= inflight_r + RES_CREDIT_W'(tag_push) - RES_CREDIT_W'(i_item_pop);
      rec_req_valid_r <= rec_issue || (rec_req_valid_r && !i_rec_req_ready);
      if (rec_issue) begin
        rec_req_r <= REC_W'(sq_index_r);
      end
      dq_valid_r <= dq_issue;
      dq_wait_r  <= dq_valid_r;
      if (dq_issue) begin
        dq_index_r <= sq_col_low;
      end
    end
  end

  assign o_rec_req_valid = rec_req_valid_r && i_rst_n;
  assign o_rec_req       = rec_req_r;
  assign o_dq_valid      = dq_valid_r && i_rst_n;
  assign o_dq_index      = dq_index_r;

  pen_fifo #(
      .WIDTH($bits(res_tag_t)),
      .DEPTH(RES_DEPTH)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (tag_push),
      .i_data (tag_in),
      .i_pop  (tag_pop),
      .o_valid(tag_valid),
      .o_data (tag_head),
      .o_empty(),
      .o_full (tag_full),
      .o_free ()
  );

  assign rec_in.ecc = i_rec_rsp_ecc;
  assign rec_in.rec = i_rec_rsp;

  pen_fifo #(
      .WIDTH($bits(rec_entry_t)),
      .DEPTH(RES_DEPTH)
  ) u_rec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (i_rec_rsp_valid),
      .i_data (rec_in),
      .i_pop  (tag_pop && tag_rec),
      .o_valid(rec_valid),
      .o_data (rec_head),
      .o_empty(),
      .o_full (rec_full),
      .o_free ()
  );

  pen_fifo #(
      .WIDTH(INACT_MAX),
      .DEPTH(RES_DEPTH)
  ) u_dq_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (dq_wait_r && i_dq_rsp_valid),
      .i_data (i_dq_transform),
      .i_pop  (i_item_pop && (item_head.entry.tag.walk == RW_COL)),
      .o_valid(dqf_valid),
      .o_data (dqf_head),
      .o_empty(),
      .o_full (dqf_full),
      .o_free ()
  );

  // ==========================================================================
  // Variable state reads
  // ==========================================================================

  assign tag_rec    = (tag_head.walk == RW_SYND) || (tag_head.walk == RW_TOUCH);
  assign var_free   = !var_req_valid_r || i_var_req_ready;
  assign entry_read = tag_rec && !i_stop && !rec_head.ecc;
  assign entry_go   = tag_valid && (!tag_rec || rec_valid) && (!entry_read || var_free);
  assign tag_pop    = entry_go;
  assign entry_push = entry_go;

  always_comb begin
    entry_in      = '0;
    entry_in.tag  = tag_head;
    entry_in.read = entry_read;
    if (tag_rec) begin
      entry_in.ecc = rec_head.ecc;
      entry_in.rec = rec_head.rec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      var_req_valid_r <= 1'b0;
      var_req_r       <= '0;
    end else begin
      var_req_valid_r <= (entry_go && entry_read) || (var_req_valid_r && !i_var_req_ready);
      if (entry_go && entry_read) begin
        var_req_r <= rec_head.rec.var_index;
      end
    end
  end

  assign o_var_req_valid = var_req_valid_r && i_rst_n;
  assign o_var_req       = var_req_r;

  pen_fifo #(
      .WIDTH($bits(res_entry_t)),
      .DEPTH(RES_DEPTH)
  ) u_entry_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (entry_push),
      .i_data (entry_in),
      .i_pop  (item_go),
      .o_valid(entry_valid),
      .o_data (entry_head),
      .o_empty(),
      .o_full (entry_full),
      .o_free ()
  );

  assign var_in.ecc   = i_var_rsp_ecc;
  assign var_in.state = i_var_rsp;

  pen_fifo #(
      .WIDTH($bits(var_entry_t)),
      .DEPTH(RES_DEPTH)
  ) u_var_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (i_var_rsp_valid),
      .i_data (var_in),
      .i_pop  (var_pop),
      .o_valid(var_valid),
      .o_data (var_head),
      .o_empty(),
      .o_full (var_full),
      .o_free ()
  );

  // ==========================================================================
  // Vector reads
  // ==========================================================================

  // A touched variable that is newly determined and not written forms no
  // value, so its vector is not read
  assign vr_free = !vr_req_valid_r || i_vr_ready;
  assign item_vread = entry_head.read && (entry_head.tag.walk == RW_TOUCH) && !commit_r && !i_stop
                      && !var_head.ecc && !touch_skip(
      entry_head.rec, i_job.k, i_job.flags.restore_parity
  );
  assign item_go = entry_valid && (!entry_head.read || var_valid) && (!item_vread || vr_free);
  assign var_pop = item_go && entry_head.read;
  assign item_push = item_go;

  always_comb begin
    item_in       = '0;
    item_in.entry = entry_head;
    item_in.vread = item_vread;
    if (entry_head.read) begin
      item_in.var_ecc = var_head.ecc;
      item_in.slot    = state_slot_t'(var_head.state.rec_index);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vr_req_valid_r <= 1'b0;
      vr_req_r       <= '0;
    end else begin
      vr_req_valid_r <= (item_go && item_vread) || (vr_req_valid_r && !i_vr_ready);
      if (item_go && item_vread) begin
        vr_req_r <= IORD_W'(var_head.state.ordinal);
      end
    end
  end

  assign o_vr_valid   = vr_req_valid_r && i_rst_n;
  assign o_vr_ordinal = vr_req_r;

  pen_fifo #(
      .WIDTH($bits(res_item_t)),
      .DEPTH(RES_DEPTH)
  ) u_item_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (item_push),
      .i_data (item_in),
      .i_pop  (i_item_pop),
      .o_valid(item_valid),
      .o_data (item_head),
      .o_empty(),
      .o_full (item_full),
      .o_free ()
  );

  assign vec_in.ecc = i_vr_rsp_ecc;
  assign vec_in.vec = i_vr_rsp;

  pen_fifo #(
      .WIDTH($bits(res_vec_t)),
      .DEPTH(RES_DEPTH)
  ) u_vec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (i_vr_rsp_valid),
      .i_data (vec_in),
      .i_pop  (i_item_pop && item_head.vread),
      .o_valid(vec_valid),
      .o_data (vec_head),
      .o_empty(),
      .o_full (vec_full),
      .o_free ()
  );

  assign o_item_valid = item_valid;
  assign o_item = item_head;
  assign o_transform_valid = dqf_valid;
  assign o_transform = dqf_head;
  assign o_vec_valid = vec_valid;
  assign o_vec = vec_head;
  assign o_quiet           = !sq_active_r && !tag_valid && !entry_valid && !rec_valid && !var_valid
                             && !rec_req_valid_r && !var_req_valid_r && !vr_req_valid_r
                             && !dq_valid_r && !dq_wait_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Reads outstanding on each port
  logic [RES_CREDIT_W:0] rec_out_r;
  logic [RES_CREDIT_W:0] var_out_r;
  logic [RES_CREDIT_W:0] vr_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_out_r <= '0;
      var_out_r <= '0;
      vr_out_r  <= '0;
    end else begin
      rec_out_r <= rec_out_r + (RES_CREDIT_W + 1)'(o_rec_req_valid && i_rec_req_ready)
                   - (RES_CREDIT_W + 1)'(i_rec_rsp_valid);
      var_out_r <= var_out_r + (RES_CREDIT_W + 1)'(o_var_req_valid && i_var_req_ready)
                   - (RES_CREDIT_W + 1)'(i_var_rsp_valid);
      vr_out_r <= vr_out_r + (RES_CREDIT_W + 1)'(o_vr_valid && i_vr_ready)
                  - (RES_CREDIT_W + 1)'(i_vr_rsp_valid);
    end
  end

  a_rec_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_req_valid && !i_rec_req_ready |=> o_rec_req_valid && $stable(
      o_rec_req
  ));

  a_var_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_var_req_valid && !i_var_req_ready |=> o_var_req_valid && $stable(
      o_var_req
  ));

  a_vr_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vr_valid && !i_vr_ready |=> o_vr_valid && $stable(
      o_vr_ordinal
  ));

  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= RES_CREDIT_W'(RES_DEPTH));

  // Responses come in request order, one for each read in flight, and find
  // room in their queues
  a_rec_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_rsp_valid |-> (rec_out_r != '0) && !rec_full);

  a_var_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_var_rsp_valid |-> (var_out_r != '0) && !var_full);

  a_vr_rsp_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vr_rsp_valid |-> (vr_out_r != '0) && !vec_full);

  a_dq_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dq_wait_r |-> i_dq_rsp_valid && !dqf_full);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!tag_push || !tag_full) && (!entry_push || !entry_full) && (!item_push || !item_full));

  // Only the vectors of queued items can still be in flight
  a_quiet_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_quiet |-> (rec_out_r == '0) && (var_out_r == '0));

  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_item_pop |-> item_valid && ((item_head.entry.tag.walk != RW_COL) || dqf_valid)
                   && (!item_head.vread || vec_valid));

endmodule
