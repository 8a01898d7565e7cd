// ============================================================================
// pen_sched_resume.sv : data-phase program of an ELIM RESUME
// ============================================================================

module pen_sched_resume
  import pen_pkg::*;
  import pen_sched_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    // The program reads the addresses, shape and flags of the job and the
    // list lengths of the summary only
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t                       i_job,
    input resume_sum_t                i_resume_sum,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       i_start,
    input phase_e                     i_phase,
    input logic                       i_stop,
    input logic        [STRIPE_W-1:0] i_last_stripe,
    input logic        [ BEATS_W-1:0] i_last_beats,
    input logic        [ BEATS_W-1:0] i_seg_beats,
    input logic        [   IDX_W-1:0] i_erased,
    input gf2_vec_t                   i_pivots,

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

    // Elimination result queries, of which only the transform is used
    output logic                    o_dq_valid,
    output logic        [COL_W-1:0] o_dq_index,
    input  logic                    i_dq_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dense_info_t             i_dq_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Vector reads
    output logic                  o_vr_valid,
    output logic     [IORD_W-1:0] o_vr_ordinal,
    input  logic                  i_vr_ready,
    input  logic                  i_vr_rsp_valid,
    input  gf2_vec_t              i_vr_rsp,
    input  logic                  i_vr_rsp_ecc,

    // Operations
    output logic o_op_valid,
    output xop_t o_op,
    input  logic i_op_ready,
    output logic o_idle
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // job shape
  logic                         commit_r;
  logic       [      CNT_W-1:0] touched_r;
  logic       [    INACT_W-1:0] pivots_count_r;
  logic       [      IDX_W-1:0] erased_r;
  logic       [      IDX_W-1:0] temp_base_r;
  gf2_vec_t                     pivots_r;

  // prefix counts of the pivots, as item numbers of the columns
  logic       [    INACT_W-1:0] col_item_r     [INACT_MAX];
  logic       [RANK_STEP_W-1:0] rank_step_r;
  logic       [    INACT_W-1:0] rank_run_r;
  logic                         rank_ready;
  logic       [ RANK_LANES-1:0] rank_bits;

  // entries from the list reads
  logic                         item_valid;
  res_item_t                    item_head;
  logic                         item_pop;
  logic                         dqf_valid;
  gf2_vec_t                     dqf_head;
  logic                         vec_valid;
  res_vec_t                     vec_head;
  logic                         fetch_quiet;

  // generator
  res_gen_e                     gen_r;
  res_gen_e                     gen_nxt;
  logic                         acc_r;
  logic                         acc_nxt;
  gf2_vec_t                     bits_r;
  gf2_vec_t                     bits_nxt;
  logic                         pick_valid_r;
  logic                         pick_valid_nxt;
  logic       [      COL_W-1:0] pick_col_r;
  logic       [      COL_W-1:0] pick_col_nxt;
  logic       [      COL_W-1:0] bits_low;
  logic       [      REC_W-1:0] item_r;
  logic       [      REC_W-1:0] item_nxt;
  logic       [      REC_W-1:0] item_base;
  logic                         acc_now;
  res_walk_e                    head_walk;
  rec_t                         head_rec;
  logic                         head_ready;
  logic                         head_src;
  logic                         head_newly;
  logic                         head_written;
  logic                         head_skip;
  logic                         head_bad;
  logic       [      IDX_W-1:0] named_index;
  logic       [      IDX_W-1:0] other_index;
  logic       [    INACT_W-1:0] term_item;
  logic       [      REC_W-1:0] term_distance;
  logic                         term_near;
  logic       [     SLOT_W-1:0] target_slot;
  logic       [     LANE_W-1:0] target_lane;
  logic                         last_stripe;
  logic       [    BEATS_W-1:0] stripe_beats;
  logic       [   OFFSET_W-1:0] stripe_offset;
  op_req_t                      op_blank;
  op_req_t                      op_arrival;
  op_req_t                      op_part;
  op_req_t                      op_term;
  op_req_t                      op_clear;
  op_req_t                      op_store;
  op_req_t                      op_copy;
  op_req_t                      op_end;

  // address pipeline
  logic                         req_valid_r;
  logic                         req_valid_nxt;
  op_req_t                      req_r;
  op_req_t                      req_nxt;
  logic                         mul_valid_r;
  op_part_t                     mul_r;
  logic                         sum_valid_r;
  op_sum_t                      sum_r;
  logic                         out_valid_r;
  xop_t                         out_r;
  logic       [     ADDR_W-1:0] base_addr;
  terms_t                       addr_terms;
  terms_t                       dest_terms;
  split_sum_t                   addr_split;
  split_sum_t                   dest_split;
  logic       [     ADDR_W-1:0] addr_sum;
  logic                         out_advance;
  logic                         mul_advance;
  logic                         sum_advance;
  logic                         req_free;

  // ==========================================================================
  // Job shape
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r       <= 1'b0;
      touched_r      <= '0;
      pivots_count_r <= '0;
      erased_r       <= '0;
      temp_base_r    <= '0;
      pivots_r       <= '0;
    end else if (i_start) begin
      commit_r       <= (i_phase == PH_COMMIT);
      touched_r      <= i_resume_sum.touched;
      pivots_count_r <= i_resume_sum.new_pivots;
      erased_r       <= i_erased;
      temp_base_r    <= {i_erased[IDX_W-2:0], 1'b0};
      pivots_r       <= i_pivots;
    end
  end

  // ==========================================================================
  // Column items
  // ==========================================================================

  // Column j of the new pivots is item p + j, its rank j being the count of
  // pivots below it. The counts are formed eight columns a cycle after the
  // start, because a 128-bit prefix count in one cycle would not meet the
  // clock. A touched variable waits for them.
  assign rank_ready = (rank_step_r == RANK_STEP_W'(RANK_STEPS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_step_r <= RANK_STEP_W'(RANK_STEPS);
      rank_run_r  <= '0;
    end else if (i_start) begin
      rank_step_r <= '0;
      rank_run_r  <= i_resume_sum.new_pivots;
    end else if (!rank_ready) begin
      rank_step_r <= rank_step_r + 1'b1;
      rank_run_r  <= rank_run_r + INACT_W'($countones(rank_bits));
    end
  end

  assign rank_bits = pivots_r[rank_step_r[RANK_STEP_W-2:0]*RANK_LANES+:RANK_LANES];

  always_ff @(posedge i_clk) begin
    if (!rank_ready) begin
      for (int lane = 0; lane < RANK_LANES; lane++) begin
        col_item_r[rank_step_r[RANK_STEP_W-2:0]*RANK_LANES+lane] <=
            rank_run_r + INACT_W'($countones(rank_bits & RANK_LANES'((1 << lane) - 1)));
      end
    end
  end

  // ==========================================================================
  // List reads
  // ==========================================================================

  pen_sched_resume_fetch u_fetch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job            (i_job),
      .i_resume_sum     (i_resume_sum),
      .i_start          (i_start),
      .i_phase          (i_phase),
      .i_stop           (i_stop),
      .i_last_stripe    (i_last_stripe),
      .i_pivots         (i_pivots),
      .i_pivots_held    (pivots_r),
      .o_rec_req_valid  (o_rec_req_valid),
      .o_rec_req        (o_rec_req),
      .i_rec_req_ready  (i_rec_req_ready),
      .i_rec_rsp_valid  (i_rec_rsp_valid),
      .i_rec_rsp        (i_rec_rsp),
      .i_rec_rsp_ecc    (i_rec_rsp_ecc),
      .o_var_req_valid  (o_var_req_valid),
      .o_var_req        (o_var_req),
      .i_var_req_ready  (i_var_req_ready),
      .i_var_rsp_valid  (i_var_rsp_valid),
      .i_var_rsp        (i_var_rsp),
      .i_var_rsp_ecc    (i_var_rsp_ecc),
      .o_dq_valid       (o_dq_valid),
      .o_dq_index       (o_dq_index),
      .i_dq_rsp_valid   (i_dq_rsp_valid),
      .i_dq_transform   (i_dq_rsp.transform),
      .o_vr_valid       (o_vr_valid),
      .o_vr_ordinal     (o_vr_ordinal),
      .i_vr_ready       (i_vr_ready),
      .i_vr_rsp_valid   (i_vr_rsp_valid),
      .i_vr_rsp         (i_vr_rsp),
      .i_vr_rsp_ecc     (i_vr_rsp_ecc),
      .o_item_valid     (item_valid),
      .o_item           (item_head),
      .i_item_pop       (item_pop),
      .o_transform_valid(dqf_valid),
      .o_transform      (dqf_head),
      .o_vec_valid      (vec_valid),
      .o_vec            (vec_head),
      .o_quiet          (fetch_quiet)
  );

  // ==========================================================================
  // Entry decode
  // ==========================================================================

  assign head_walk = item_head.entry.tag.walk;
  assign head_rec = item_head.entry.rec;
  assign head_ready   = item_valid && ((head_walk != RW_COL) || dqf_valid)
                        && (!item_head.vread || vec_valid)
                        && ((head_walk != RW_TOUCH) || rank_ready || commit_r);
  assign head_src = (head_rec.chk_index != NO_SOURCE);
  assign head_newly = head_rec.chk_index[0];
  assign head_skip = touch_skip(head_rec, i_job.k, i_job.flags.restore_parity);
  assign head_written = head_newly && !head_skip;
  assign head_bad     = i_stop || item_head.entry.ecc || item_head.var_ecc
                        || (item_head.vread && vec_head.ecc);

  // Work slots of the partial value: the one state-in names and the other
  assign named_index  = (item_head.slot.slot == QSLOT_B) ? erased_r + IDX_W'(item_head.slot.ordinal)
                                                         : IDX_W'(item_head.slot.ordinal);
  assign other_index  = (item_head.slot.slot == QSLOT_A) ? erased_r + IDX_W'(item_head.slot.ordinal)
                                                         : IDX_W'(item_head.slot.ordinal);

  // Item numbers restart with each stripe
  assign item_base = item_head.entry.tag.first ? '0 : item_r;
  assign acc_now = (gen_r != RG_FIRST) && acc_r;

  // A term of item y is still in symbol slot y mod 64 while fewer than 64
  // items followed it
  assign term_item = (head_walk == RW_COL) ? INACT_W'(pick_col_r) : col_item_r[pick_col_r];
  assign term_distance = item_r - REC_W'(term_item);
  assign term_near = (term_distance < REC_W'(SLOTS));

  assign target_slot = (gen_r == RG_FIRST) ? item_base[SLOT_W-1:0] : item_r[SLOT_W-1:0];
  assign target_lane = target_slot[LANE_W-1:0];
  assign last_stripe = (item_head.entry.tag.stripe == i_last_stripe);
  assign stripe_beats = last_stripe ? i_last_beats : BEATS_W'(STRIPE_BEATS);
  assign stripe_offset = OFFSET_W'({item_head.entry.tag.stripe, STRIPE_SHIFT'(0)});

  assign bits_low = lowest_column(bits_r);

  // ==========================================================================
  // Operation templates
  // ==========================================================================

  always_comb begin
    op_blank             = '0;
    op_blank.beats       = stripe_beats;
    op_blank.stripe      = item_head.entry.tag.stripe;
    op_blank.last_stripe = last_stripe;
    op_blank.offset      = stripe_offset;
    op_blank.seg         = head_rec.var_index;
    for (int lane = 0; lane < LANES; lane++) begin
      if (LANE_W'(lane) == target_lane) begin
        op_blank.grp.valid[lane] = 1'b1;
        op_blank.grp.load[lane]  = !acc_now;
        op_blank.grp.slot[lane]  = target_slot;
        op_blank.grp.coef[lane]  = GF_W'(1);
      end
    end

    // arrival of the syndrome, first term of its item
    op_arrival          = op_blank;
    op_arrival.kind     = XOP_FETCH;
    op_arrival.base     = BASE_BLOCK;
    op_arrival.index    = head_rec.var_index;
    op_arrival.crc      = i_job.flags.trailers;
    op_arrival.grp.load = op_blank.grp.valid;
    if (!head_src) begin
      op_arrival.grp = '0;
    end

    // partial value from the slot that state-in names
    op_part       = op_blank;
    op_part.kind  = XOP_FETCH;
    op_part.base  = BASE_SCRATCH;
    op_part.index = named_index;

    // syndrome or column value
    op_term       = op_blank;
    if (term_near) begin
      op_term.kind     = XOP_SLOT;
      op_term.src_slot = term_item[SLOT_W-1:0];
    end else begin
      op_term.kind  = XOP_FETCH;
      op_term.base  = BASE_SCRATCH;
      op_term.index = temp_base_r + IDX_W'(term_item);
    end

    // slot of an entry without a term
    op_clear          = op_blank;
    op_clear.kind     = XOP_SLOT;
    op_clear.src_slot = target_slot;
    op_clear.grp.load = op_blank.grp.valid;
    op_clear.grp.coef = '0;

    // value of the item to its slot, segment or temporary
    op_store          = op_blank;
    op_store.kind     = XOP_STORE;
    op_store.grp      = '0;
    op_store.src_slot = target_slot;
    op_store.base     = BASE_SCRATCH;
    if (head_walk != RW_TOUCH) begin
      op_store.index = temp_base_r + IDX_W'(item_r);
    end else if (head_written && !i_job.flags.trailers) begin
      op_store.base  = BASE_BLOCK;
      op_store.index = head_rec.var_index;
    end else begin
      op_store.index = other_index;
    end

    // commit copy from the new slot to the segment
    op_copy            = '0;
    op_copy.kind       = XOP_COPY;
    op_copy.base       = BASE_SCRATCH;
    op_copy.index      = other_index;
    op_copy.dest_index = head_rec.var_index;
    op_copy.beats      = i_seg_beats;
    op_copy.seg        = head_rec.var_index;

    op_end             = '0;
    op_end.kind        = XOP_END;
  end

  // ==========================================================================
  // Generator step
  // ==========================================================================

  always_comb begin
    gen_nxt        = gen_r;
    acc_nxt        = acc_r;
    bits_nxt       = bits_r;
    pick_valid_nxt = pick_valid_r;
    pick_col_nxt   = pick_col_r;
    item_nxt       = item_r;
    item_pop       = 1'b0;
    req_valid_nxt  = 1'b0;
    req_nxt        = op_end;

    unique case (gen_r)
      RG_FIRST: begin
        if (head_ready && req_free) begin
          acc_nxt  = 1'b0;
          item_nxt = item_base;
          if (head_walk == RW_END) begin
            item_pop      = 1'b1;
            req_valid_nxt = 1'b1;
            req_nxt       = op_end;
          end else if (commit_r) begin
            item_pop      = 1'b1;
            req_valid_nxt = !head_bad && i_job.flags.trailers && head_written;
            req_nxt       = op_copy;
          end else if (head_bad) begin
            item_pop = 1'b1;
          end else begin
            unique case (head_walk)
              RW_SYND: begin
                req_valid_nxt = head_src || i_job.flags.trailers;
                req_nxt       = op_arrival;
                if (head_src) begin
                  acc_nxt = 1'b1;
                  gen_nxt = (item_head.slot.slot != QSLOT_NONE) ? RG_PART : RG_STORE;
                end else begin
                  item_pop = 1'b1;
                end
              end
              RW_COL: begin
                bits_nxt = dqf_head;
                gen_nxt  = RG_BITS;
              end
              default: begin
                if (head_skip) begin
                  item_pop = 1'b1;
                end else begin
                  bits_nxt = vec_head.vec & pivots_r;
                  gen_nxt  = RG_BITS;
                  if (item_head.slot.slot != QSLOT_NONE) begin
                    acc_nxt       = 1'b1;
                    req_valid_nxt = 1'b1;
                    req_nxt       = op_part;
                  end
                end
              end
            endcase
          end
        end
      end

      RG_PART: begin
        if (req_free) begin
          req_valid_nxt = !i_stop;
          req_nxt       = op_part;
          gen_nxt       = RG_STORE;
        end
      end

      // The lowest column or source is picked a cycle ahead of its
      // operation, so that the lookup of its item starts from a register
      RG_BITS: begin
        if (pick_valid_r && req_free) begin
          req_valid_nxt  = !i_stop;
          req_nxt        = op_term;
          acc_nxt        = 1'b1;
          pick_valid_nxt = 1'b0;
        end
        if ((bits_r != '0) && (!pick_valid_r || req_free)) begin
          pick_valid_nxt = 1'b1;
          pick_col_nxt   = bits_low;
          bits_nxt       = bits_r & (bits_r - 1'b1);
        end
        if ((bits_r == '0) && !pick_valid_r) begin
          gen_nxt = acc_r ? RG_STORE : RG_CLEAR;
        end
      end

      RG_CLEAR: begin
        if (req_free) begin
          req_valid_nxt = !i_stop;
          req_nxt       = op_clear;
          acc_nxt       = 1'b1;
          gen_nxt       = RG_STORE;
        end
      end

      default: begin
        if (req_free) begin
          req_valid_nxt = !i_stop;
          req_nxt       = op_store;
          item_pop      = 1'b1;
          item_nxt      = item_r + 1'b1;
          gen_nxt       = RG_FIRST;
        end
      end
    endcase

    if (i_start) begin
      gen_nxt        = RG_FIRST;
      pick_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r        <= RG_FIRST;
      acc_r        <= 1'b0;
      bits_r       <= '0;
      pick_valid_r <= 1'b0;
      pick_col_r   <= '0;
      item_r       <= '0;
    end else begin
      gen_r        <= gen_nxt;
      acc_r        <= acc_nxt;
      bits_r       <= bits_nxt;
      pick_valid_r <= pick_valid_nxt;
      pick_col_r   <= pick_col_nxt;
      item_r       <= item_nxt;
    end
  end

  // ==========================================================================
  // Address pipeline
  // ==========================================================================

  assign req_free    = !req_valid_r || mul_advance;
  assign out_advance = !out_valid_r || i_op_ready;
  assign sum_advance = !sum_valid_r || out_advance;
  assign mul_advance = !mul_valid_r || sum_advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      mul_valid_r <= 1'b0;
      sum_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (req_free) begin
        req_valid_r <= req_valid_nxt;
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

  always_comb begin
    unique case (req_r.base)
      BASE_BLOCK:   base_addr = i_job.block_base;
      BASE_SCRATCH: base_addr = i_job.scratch_base;
      default:      base_addr = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (req_free) begin
      req_r <= req_nxt;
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
  assign o_op = out_r;
  assign o_idle     = fetch_quiet && !item_valid && !req_valid_r && !mul_valid_r && !sum_valid_r
                      && !out_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic             made;
  logic [IDX_W+1:0] item_limit;

  assign made       = req_free && req_valid_nxt;
  assign item_limit = (IDX_W + 2)'(pivots_count_r) * 2 + (IDX_W + 2)'(touched_r);

  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid && !i_op_ready |=> o_op_valid && $stable(
      o_op
  ));

  // A syndrome is item i for source i, and column j is item p + j
  a_synd_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && (gen_r == RG_FIRST) && (head_walk == RW_SYND) && head_src
    |-> item_base == REC_W'(head_rec.chk_index));

  a_col_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_ready && req_free && (gen_r == RG_FIRST) && (head_walk == RW_COL) && !head_bad
    |-> item_base == REC_W'(pivots_count_r) + REC_W'(item_head.entry.tag.rank));

  a_item_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && (req_nxt.kind == XOP_STORE) |-> (IDX_W + 2)'(item_r) < item_limit);

  a_term_earlier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && (gen_r == RG_BITS) |-> REC_W'(term_item) < item_r);

  // State-in stays valid: a touched variable is stored to its other slot,
  // and the rest of the stores go to temporaries from 2E
  a_store_not_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && (req_nxt.kind == XOP_STORE) && (req_nxt.base == BASE_SCRATCH)
    |-> (req_nxt.index >= temp_base_r)
        || ((head_walk == RW_TOUCH) && ((item_head.slot.slot == QSLOT_NONE)
                                        || (req_nxt.index != named_index))));

  a_copy_not_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && (req_nxt.kind == XOP_COPY) |-> i_job.flags.trailers && commit_r);

  // Only the arrivals are read from the block
  a_block_reads_arrivals :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && (req_nxt.kind == XOP_FETCH) && (req_nxt.base == BASE_BLOCK)
    |-> (head_walk == RW_SYND) && (req_nxt.crc == i_job.flags.trailers));

  a_end_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && (req_nxt.kind == XOP_END) |-> fetch_quiet && !vec_valid && !dqf_valid);

  assign addr_sum = join_sum(addr_split);

  a_addr_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mul_valid_r |-> addr_sum == mul_r.base + ADDR_W'(mul_r.op.offset)
                    + ADDR_W'(PROD_W'(mul_r.op.index) * PROD_W'(i_job.stride)));

  // The sum stage holds its operation while the last stage is stalled
  a_sum_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sum_valid_r && !out_advance |=> sum_valid_r && $stable(
      sum_r
  ));

endmodule
