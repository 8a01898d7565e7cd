// ============================================================================
// pen_sched_gen.sv : symbol operation generator and address pipeline
// ============================================================================

module pen_sched_gen
  import pen_pkg::*;
  import pen_sched_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    // The generator reads the addresses, shape and flags of the job only
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t                  i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  i_start,
    input phase_e                i_phase,
    input logic                  i_check,
    input logic                  i_failed,
    input logic                  i_unknown,
    input logic                  i_err,
    input logic   [STRIPE_W-1:0] i_last_stripe,
    input logic   [ BEATS_W-1:0] i_last_beats,
    input logic   [ BEATS_W-1:0] i_seg_beats,
    input logic   [     REC_W:0] i_rec_first,
    input logic   [   IDX_W-1:0] i_erased,
    input logic                  i_dense,

    // Failed residual check, and the residual walk still to be tested
    input  logic                i_check_failed,
    output logic                o_halt,
    output logic                o_keep_valid,
    output logic [STRIPE_W-1:0] o_keep_stripe,

    // Tokens and their variable states
    input  logic       i_tok_valid,
    input  token_t     i_tok,
    output logic       o_tok_pop,
    input  logic       i_var_valid,
    input  var_entry_t i_var,
    output logic       o_var_pop,

    // Operations
    output logic o_op_valid,
    output xop_t o_op,
    input  logic i_op_ready,

    // Bitmap phase counts
    output logic [15:0] o_recovered,
    output logic [15:0] o_restored,
    output logic [15:0] o_unrecovered,
    output logic        o_incomplete
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // current record entry, syndrome or column
  walk_e                    ent_walk_r;
  walk_e                    ent_walk_nxt;
  logic      [   REC_W-1:0] ent_entry_r;
  logic      [   REC_W-1:0] ent_entry_nxt;
  logic      [STRIPE_W-1:0] ent_stripe_r;
  logic      [STRIPE_W-1:0] ent_stripe_nxt;
  logic      [   IDX_W-1:0] ent_var_r;
  logic      [   IDX_W-1:0] ent_var_nxt;
  base_sel_e                ent_home_base_r;
  base_sel_e                ent_home_base_nxt;
  logic      [   IDX_W-1:0] ent_home_index_r;
  logic      [   IDX_W-1:0] ent_home_index_nxt;
  logic                     ent_acc_r;
  logic                     ent_acc_nxt;
  logic                     close_pend_r;
  logic                     close_pend_nxt;

  // failed residual check
  logic                     tested_r;
  logic                     tested_nxt;
  logic                     halt_r;
  logic                     halt_nxt;
  logic                     keep_valid_r;
  logic                     keep_valid_nxt;
  logic      [STRIPE_W-1:0] keep_stripe_r;
  logic      [STRIPE_W-1:0] keep_stripe_nxt;
  logic                     keep_entry;

  // bitmap phase
  logic      [  DATA_W-1:0] bm_word_r;
  logic      [  DATA_W-1:0] bm_word_nxt;
  logic      [        15:0] recovered_r;
  logic      [        15:0] recovered_nxt;
  logic      [        15:0] restored_r;
  logic      [        15:0] restored_nxt;
  logic      [        15:0] unrecovered_r;
  logic      [        15:0] unrecovered_nxt;
  logic                     incomplete_r;
  logic                     incomplete_nxt;

  // pipeline
  logic                     req_valid_r;
  logic                     req_valid_nxt;
  op_req_t                  req_r;
  op_req_t                  req_nxt;
  logic                     mul_valid_r;
  op_part_t                 mul_r;
  logic                     out_valid_r;
  xop_t                     out_r;
  logic      [  ADDR_W-1:0] base_addr;
  terms_t                   addr_terms;
  terms_t                   dest_terms;
  logic      [  ADDR_W-1:0] addr_sum;
  logic      [  ADDR_W-1:0] dest_sum;
  logic                     out_advance;
  logic                     mul_advance;
  logic                     req_free;

  // token decode
  logic                     tok_ready;
  logic                     pop;
  logic                     bad;
  vstate_t                  state;
  logic                     encode;
  logic                     parity_wanted;
  logic                     tok_source;
  logic                     tok_written;
  base_sel_e                final_base;
  logic      [   IDX_W-1:0] final_index;
  base_sel_e                first_base;
  logic      [   IDX_W-1:0] first_index;
  base_sel_e                head_base;
  logic      [   IDX_W-1:0] head_index;
  base_sel_e                member_base;
  logic      [   IDX_W-1:0] member_index;
  logic      [   IDX_W-1:0] syndrome_index;
  logic                     member_adds;
  logic      [     REC_W:0] distance;
  logic                     near;
  logic                     resident;
  logic      [  SLOT_W-1:0] target_slot;
  logic      [  LANE_W-1:0] target_lane;
  logic      [ BEATS_W-1:0] stripe_beats;
  logic                     last_stripe;
  logic      [OFFSET_W-1:0] stripe_offset;
  op_req_t                  op_blank;
  op_req_t                  op_acc;
  op_req_t                  op_clear;
  op_req_t                  op_store;
  op_req_t                  op_test;
  op_req_t                  op_close;
  op_req_t                  op_first_read;
  op_req_t                  op_copy;
  op_req_t                  op_bitmap;
  op_req_t                  op_end;
  logic                     bm_bit;
  logic                     bm_flush;
  logic                     bm_last;
  logic      [  DATA_W-1:0] bm_word_new;

  // ==========================================================================
  // Token decode
  // ==========================================================================

  assign encode        = (i_job.opcode == OPC_ENCODE);
  assign parity_wanted = encode || i_job.flags.restore_parity;
  assign state         = i_var.state;

  assign tok_ready     = i_tok_valid && (!i_tok.read || i_var_valid);
  assign req_free      = !req_valid_r || mul_advance;
  assign pop           = req_free && !close_pend_r && tok_ready;
  assign o_tok_pop     = pop;
  assign o_var_pop     = pop && i_tok.read;
  assign bad           = i_err || i_tok.ecc || (i_tok.read && i_var.ecc);

  // A variable is written when it is erased, determined and requested
  assign tok_source    = (CNT_W'(i_tok.index) < i_job.k);
  assign tok_written   = state.erased && state.resolved && (tok_source || parity_wanted);

  // Final home, and the pass-1 home of a variable with a non-zero
  // coefficient vector, which keeps partial values out of the segments
  always_comb begin
    if (i_job.flags.trailers || i_job.flags.check || !tok_written) begin
      final_base  = BASE_SCRATCH;
      final_index = IDX_W'(state.ordinal);
    end else begin
      final_base  = BASE_BLOCK;
      final_index = i_tok.index;
    end
    if (state.zero_vec) begin
      first_base  = final_base;
      first_index = final_index;
    end else begin
      first_base  = BASE_SCRATCH;
      first_index = IDX_W'(state.ordinal);
    end
  end

  // Syndrome of pivot source s in scratch slot erased + s
  assign syndrome_index = i_erased + i_tok.index;

  // Target of the entry that a head token opens
  always_comb begin
    unique case (i_tok.walk)
      WALK_PASS1: begin
        head_base  = first_base;
        head_index = first_index;
      end
      WALK_SYND: begin
        head_base  = BASE_SCRATCH;
        head_index = i_erased + IDX_W'(i_tok.entry);
      end
      default: begin
        head_base  = final_base;
        head_index = final_index;
      end
    endcase
  end

  // Slot p mod 64 still holds entry p while fewer than 64 entries followed
  // it. Pass 2 trusts only the slots it wrote itself. Residual r is numbered
  // rec_len + r, so it follows the last entry of pass 2, or of pass 1 when
  // there is no dense step.
  assign distance = {1'b0, ent_entry_r} - {1'b0, state.rec_index};
  assign near     = !distance[REC_W] && (distance[REC_W-1:SLOT_W] == '0)
                    && (distance[SLOT_W-1:0] != '0);
  always_comb begin
    unique case (ent_walk_r)
      WALK_PASS1: resident = near;
      WALK_PASS2: resident = near && ({1'b0, state.rec_index} >= i_rec_first);
      WALK_RESID: resident = near && (!i_dense || ({1'b0, state.rec_index} >= i_rec_first));
      default:    resident = 1'b0;
    endcase
  end

  // Source of a member. Inactive variables count as zero in pass 1 and the
  // dense step, and free ones in pass 2 and the residual sums too.
  always_comb begin
    member_adds  = 1'b1;
    member_base  = final_base;
    member_index = final_index;
    if (i_tok.kind == TOK_SYND) begin
      member_base  = BASE_SCRATCH;
      member_index = syndrome_index;
    end else if (!state.erased) begin
      member_base  = BASE_BLOCK;
      member_index = i_tok.index;
    end else if (state.inactive) begin
      member_adds = ((ent_walk_r == WALK_PASS2) || (ent_walk_r == WALK_RESID)) && !state.zero_vec;
    end else if ((ent_walk_r != WALK_PASS2) && (ent_walk_r != WALK_RESID)) begin
      member_base  = first_base;
      member_index = first_index;
    end
  end

  assign target_slot   = ent_entry_r[SLOT_W-1:0];
  assign target_lane   = ent_entry_r[LANE_W-1:0];
  assign last_stripe   = (ent_stripe_r == i_last_stripe);
  assign stripe_beats  = last_stripe ? i_last_beats : BEATS_W'(STRIPE_BEATS);
  assign stripe_offset = OFFSET_W'({ent_stripe_r, STRIPE_SHIFT'(0)});

  // ==========================================================================
  // Operation templates
  // ==========================================================================

  always_comb begin
    op_blank           = '0;

    // accumulate into the entry's slot
    op_acc             = op_blank;
    op_acc.beats       = stripe_beats;
    op_acc.seg         = i_tok.index;
    op_acc.stripe      = ent_stripe_r;
    op_acc.last_stripe = last_stripe;
    op_acc.offset      = stripe_offset;
    for (int lane = 0; lane < LANES; lane++) begin
      if (LANE_W'(lane) == target_lane) begin
        op_acc.grp.valid[lane] = 1'b1;
        op_acc.grp.load[lane]  = !ent_acc_r;
        op_acc.grp.slot[lane]  = target_slot;
        op_acc.grp.coef[lane]  = GF_W'(1);
      end
    end
    if (i_tok.kind == TOK_MEMBER && state.erased && !state.inactive && resident) begin
      op_acc.kind     = XOP_SLOT;
      op_acc.src_slot = state.rec_index[SLOT_W-1:0];
    end else begin
      op_acc.kind  = XOP_FETCH;
      op_acc.base  = member_base;
      op_acc.index = member_index;
      op_acc.crc   = i_job.flags.trailers && (i_tok.kind == TOK_MEMBER) && !state.erased;
    end

    // clear the entry's slot when its check has no other variable
    op_clear          = op_blank;
    op_clear.kind     = XOP_SLOT;
    op_clear.beats    = stripe_beats;
    op_clear.stripe   = ent_stripe_r;
    op_clear.src_slot = target_slot;
    for (int lane = 0; lane < LANES; lane++) begin
      if (LANE_W'(lane) == target_lane) begin
        op_clear.grp.valid[lane] = 1'b1;
        op_clear.grp.load[lane]  = 1'b1;
        op_clear.grp.slot[lane]  = target_slot;
      end
    end

    // store the entry's slot to its home
    op_store             = op_blank;
    op_store.kind        = XOP_STORE;
    op_store.base        = ent_home_base_r;
    op_store.index       = ent_home_index_r;
    op_store.offset      = stripe_offset;
    op_store.beats       = stripe_beats;
    op_store.seg         = ent_var_r;
    op_store.stripe      = ent_stripe_r;
    op_store.last_stripe = last_stripe;
    op_store.src_slot    = target_slot;

    // test the residual sum in the entry's slot
    op_test              = op_blank;
    op_test.kind         = XOP_TEST;
    op_test.beats        = stripe_beats;
    op_test.seg          = ent_var_r;
    op_test.stripe       = ent_stripe_r;
    op_test.last_stripe  = last_stripe;
    op_test.src_slot     = target_slot;

    op_close             = (ent_walk_r == WALK_RESID) ? op_test : op_store;

    // first read of a received member after a failed check, applied to no
    // slot
    op_first_read        = op_acc;
    op_first_read.grp    = '0;

    // commit copy from scratch to the segment
    op_copy              = op_blank;
    op_copy.kind         = XOP_COPY;
    op_copy.base         = BASE_SCRATCH;
    op_copy.index        = IDX_W'(state.ordinal);
    op_copy.dest_index   = i_tok.index;
    op_copy.beats        = i_seg_beats;
    op_copy.seg          = i_tok.index;

    // unrecovered bitmap word
    op_bitmap            = op_blank;
    op_bitmap.kind       = XOP_BITMAP;
    op_bitmap.base       = BASE_UNREC;
    op_bitmap.offset     = OFFSET_W'({i_tok.index[IDX_W-1:WORD_BIT_W], BEAT_SHIFT'(0)});
    op_bitmap.beats      = BEATS_W'(1);
    op_bitmap.imm        = bm_word_new;

    op_end               = op_blank;
    op_end.kind          = XOP_END;
  end

  // ==========================================================================
  // Bitmap bit of a variable
  // ==========================================================================

  always_comb begin
    // A state word that cannot be read lists its segment as unrecovered
    bm_bit = tok_source && (i_unknown || (i_tok.read && i_var.ecc)
                            || (state.erased && !(state.resolved && !i_failed)));
    bm_last = (CNT_W'(i_tok.index) == i_job.k - 1'b1);
    bm_flush = tok_source && ((&i_tok.index[WORD_BIT_W-1:0]) || bm_last);
    bm_word_new = (i_tok.index[WORD_BIT_W-1:0] == '0) ? '0 : bm_word_r;
    bm_word_new[i_tok.index[WORD_BIT_W-1:0]] = bm_bit;
  end

  // ==========================================================================
  // Generator step
  // ==========================================================================

  always_comb begin
    ent_walk_nxt       = ent_walk_r;
    ent_entry_nxt      = ent_entry_r;
    ent_stripe_nxt     = ent_stripe_r;
    ent_var_nxt        = ent_var_r;
    ent_home_base_nxt  = ent_home_base_r;
    ent_home_index_nxt = ent_home_index_r;
    ent_acc_nxt        = ent_acc_r;
    close_pend_nxt     = close_pend_r;
    tested_nxt         = tested_r;
    bm_word_nxt        = bm_word_r;
    recovered_nxt      = recovered_r;
    restored_nxt       = restored_r;
    unrecovered_nxt    = unrecovered_r;
    incomplete_nxt     = incomplete_r;
    req_valid_nxt      = 1'b0;
    req_nxt            = op_blank;

    if (req_free && close_pend_r) begin
      close_pend_nxt = 1'b0;
      req_valid_nxt  = !i_err && keep_entry;
      req_nxt        = op_close;
    end else if (pop) begin
      if (i_tok.kind == TOK_END) begin
        req_valid_nxt = 1'b1;
        req_nxt       = op_end;
      end else begin
        unique case (i_phase)

          // data phase walk
          PH_DATA: begin
            if (i_tok.kind == TOK_HEAD) begin
              ent_walk_nxt       = i_tok.walk;
              ent_entry_nxt      = i_tok.entry;
              ent_stripe_nxt     = i_tok.stripe;
              ent_var_nxt        = i_tok.index;
              ent_home_base_nxt  = head_base;
              ent_home_index_nxt = head_index;
              ent_acc_nxt        = 1'b0;
              if ((i_tok.walk != WALK_RESID) || (i_tok.stripe != ent_stripe_r)) begin
                tested_nxt = 1'b0;
              end
            end else if (!keep_entry) begin
              // after a failed check, only the reads of received segments
              // that carry their CRC
              if (i_job.flags.trailers && (i_tok.kind == TOK_MEMBER) && !state.erased) begin
                req_valid_nxt = !bad;
                req_nxt       = op_first_read;
              end
            end else begin
              if ((i_tok.kind == TOK_SYND) || (i_tok.kind == TOK_MEMBER && member_adds)) begin
                req_valid_nxt = !bad;
                req_nxt       = op_acc;
                ent_acc_nxt   = 1'b1;
                if (i_tok.last) begin
                  close_pend_nxt = !bad;
                end
              end else if (i_tok.last) begin
                if (ent_acc_r) begin
                  req_valid_nxt = !bad;
                  req_nxt       = op_close;
                end else begin
                  req_valid_nxt  = !bad;
                  req_nxt        = op_clear;
                  close_pend_nxt = !bad;
                end
              end
            end
          end

          // commit copies
          PH_COMMIT: begin
            req_valid_nxt = !bad && tok_written;
            req_nxt       = op_copy;
          end

          // unrecovered bitmap and counts
          PH_BITMAP: begin
            bm_word_nxt     = bm_word_new;
            req_valid_nxt   = bm_flush && !i_check;
            req_nxt         = op_bitmap;
            unrecovered_nxt = unrecovered_r + 16'(bm_bit);
            if (i_unknown) begin
              incomplete_nxt = 1'b1;
            end else begin
              if (!i_failed && tok_written) begin
                if (tok_source) begin
                  recovered_nxt = recovered_r + 16'd1;
                end else begin
                  restored_nxt = restored_r + 16'd1;
                end
              end
              if (state.erased && !state.resolved && (tok_source || parity_wanted)) begin
                incomplete_nxt = 1'b1;
              end
            end
          end

          default: begin
          end
        endcase
      end
    end

    if (req_valid_nxt && (req_nxt.kind == XOP_TEST)) begin
      tested_nxt = 1'b1;
    end

    if (i_start) begin
      close_pend_nxt  = 1'b0;
      tested_nxt      = 1'b0;
      ent_acc_nxt     = 1'b0;
      recovered_nxt   = '0;
      restored_nxt    = '0;
      unrecovered_nxt = '0;
      incomplete_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_walk_r       <= WALK_PASS1;
      ent_entry_r      <= '0;
      ent_stripe_r     <= '0;
      ent_var_r        <= '0;
      ent_home_base_r  <= BASE_NONE;
      ent_home_index_r <= '0;
      ent_acc_r        <= 1'b0;
      close_pend_r     <= 1'b0;
      tested_r         <= 1'b0;
      bm_word_r        <= '0;
      recovered_r      <= '0;
      restored_r       <= '0;
      unrecovered_r    <= '0;
      incomplete_r     <= 1'b0;
    end else begin
      ent_walk_r       <= ent_walk_nxt;
      ent_entry_r      <= ent_entry_nxt;
      ent_stripe_r     <= ent_stripe_nxt;
      ent_var_r        <= ent_var_nxt;
      ent_home_base_r  <= ent_home_base_nxt;
      ent_home_index_r <= ent_home_index_nxt;
      ent_acc_r        <= ent_acc_nxt;
      close_pend_r     <= close_pend_nxt;
      tested_r         <= tested_nxt;
      bm_word_r        <= bm_word_nxt;
      recovered_r      <= recovered_nxt;
      restored_r       <= restored_nxt;
      unrecovered_r    <= unrecovered_nxt;
      incomplete_r     <= incomplete_nxt;
    end
  end

  // ==========================================================================
  // Failed residual check
  // ==========================================================================

  // Every failing check of the failing stripe must be tested, so the
  // residual walk in progress is finished when one of its TESTs has been made,
  // because the failure may be its own. Otherwise the failure is of an
  // earlier stripe, whose TESTs are all made. Everything after that is
  // dropped, or reduced to the reads of received segments with trailers.
  assign keep_entry = !halt_r || (keep_valid_r && (ent_walk_r == WALK_RESID)
                                  && (ent_stripe_r == keep_stripe_r));

  always_comb begin
    halt_nxt        = halt_r;
    keep_valid_nxt  = keep_valid_r;
    keep_stripe_nxt = keep_stripe_r;
    if (i_check_failed && !halt_r) begin
      halt_nxt        = 1'b1;
      keep_valid_nxt  = tested_nxt;
      keep_stripe_nxt = ent_stripe_nxt;
    end
    if (i_start) begin
      halt_nxt       = 1'b0;
      keep_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_r        <= 1'b0;
      keep_valid_r  <= 1'b0;
      keep_stripe_r <= '0;
    end else begin
      halt_r        <= halt_nxt;
      keep_valid_r  <= keep_valid_nxt;
      keep_stripe_r <= keep_stripe_nxt;
    end
  end

  assign o_halt        = halt_r;
  assign o_keep_valid  = keep_valid_r;
  assign o_keep_stripe = keep_stripe_r;

  // ==========================================================================
  // Address pipeline
  // ==========================================================================

  assign out_advance   = !out_valid_r || i_op_ready;
  assign mul_advance   = !mul_valid_r || out_advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      mul_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (req_free) begin
        req_valid_r <= req_valid_nxt;
      end
      if (mul_advance) begin
        mul_valid_r <= req_valid_r;
      end
      if (out_advance) begin
        out_valid_r <= mul_valid_r;
      end
    end
  end

  // Base of the operation, taken from the job
  always_comb begin
    unique case (req_r.base)
      BASE_BLOCK:   base_addr = i_job.block_base;
      BASE_SCRATCH: base_addr = i_job.scratch_base;
      BASE_UNREC:   base_addr = i_job.unrec_addr;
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
  assign addr_sum   = sum_terms(addr_terms);
  assign dest_sum   = sum_terms(dest_terms);

  always_ff @(posedge i_clk) begin
    if (out_advance) begin
      out_r.kind        <= mul_r.op.kind;
      out_r.addr        <= addr_sum;
      out_r.dest        <= dest_sum;
      out_r.beats       <= mul_r.op.beats;
      out_r.seg         <= mul_r.op.seg;
      out_r.stripe      <= mul_r.op.stripe;
      out_r.crc         <= mul_r.op.crc;
      out_r.last_stripe <= mul_r.op.last_stripe;
      out_r.chain       <= mul_r.op.chain;
      out_r.src_slot    <= mul_r.op.src_slot;
      out_r.grp         <= mul_r.op.grp;
      out_r.imm         <= mul_r.op.imm;
    end
  end

  assign o_op_valid    = out_valid_r && i_rst_n;
  assign o_op          = out_r;
  assign o_recovered   = recovered_r;
  assign o_restored    = restored_r;
  assign o_unrecovered = unrecovered_r;
  assign o_incomplete  = incomplete_r;

`ifndef SYNTHESIS
  // testbench access to the RAM arrays, never synthesized
  // verilator coverage_off
  // ==========================================================================
  // Beat counts (simulation only)
  // ==========================================================================

  // Memory beats that each walk fetches, and the cycles in which the symbol
  // engine holds an operation or waits for one, printed at END with
  // +sched_beats
  longint unsigned beats_pass1;
  longint unsigned beats_dense;
  longint unsigned beats_pass2;
  longint unsigned beats_slot;
  longint unsigned beats_store;
  longint unsigned beats_resid;
  longint unsigned beats_drain;
  longint unsigned tests;
  longint unsigned cycles_held;
  longint unsigned cycles_empty;
  logic            op_made;
  logic            running;

  assign op_made = req_free && req_valid_nxt;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      beats_pass1  <= 0;
      beats_dense  <= 0;
      beats_pass2  <= 0;
      beats_slot   <= 0;
      beats_store  <= 0;
      beats_resid  <= 0;
      beats_drain  <= 0;
      tests        <= 0;
      cycles_held  <= 0;
      cycles_empty <= 0;
      running      <= 1'b1;
    end else if (running) begin
      if (op_made && req_nxt.kind == XOP_FETCH && !keep_entry) begin
        beats_drain <= beats_drain + longint'(req_nxt.beats);
      end else if (op_made && req_nxt.kind == XOP_FETCH) begin
        unique case (ent_walk_r)
          WALK_PASS1: beats_pass1 <= beats_pass1 + longint'(req_nxt.beats);
          WALK_PASS2: beats_pass2 <= beats_pass2 + longint'(req_nxt.beats);
          WALK_RESID: beats_resid <= beats_resid + longint'(req_nxt.beats);
          default:    beats_dense <= beats_dense + longint'(req_nxt.beats);
        endcase
      end
      if (op_made && req_nxt.kind == XOP_TEST) begin
        tests <= tests + 1;
      end
      if (op_made && req_nxt.kind == XOP_SLOT) begin
        beats_slot <= beats_slot + longint'(req_nxt.beats);
      end
      if (op_made && req_nxt.kind == XOP_STORE) begin
        beats_store <= beats_store + longint'(req_nxt.beats);
      end
      if (o_op_valid && !i_op_ready) begin
        cycles_held <= cycles_held + 1;
      end
      if (!o_op_valid) begin
        cycles_empty <= cycles_empty + 1;
      end
    end
    if (o_op_valid && i_op_ready && (o_op.kind == XOP_END)) begin
      running <= 1'b0;
      if ((i_phase == PH_DATA) && $test$plusargs("sched_beats")) begin
        $display("MEASURE %-16s pass1=%0d dense=%0d pass2=%0d (beats fetched by the data phase)",
                 "data_beats", beats_pass1, beats_dense, beats_pass2);
        $display("MEASURE %-16s slot=%0d store=%0d held=%0d empty=%0d %s", "data_ops", beats_slot,
                 beats_store, cycles_held, cycles_empty,
                 "(slot and store beats, cycles with an operation held or none offered)");
        if (i_job.flags.check) begin
          $display("MEASURE %-16s resid=%0d tests=%0d drain=%0d halted=%0d %s", "check_beats",
                   beats_resid, tests, beats_drain, halt_r,
                   "(beats fetched by the residual sums and after a failed check)");
        end
      end
    end
  end
  // verilator coverage_on
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Program-order checks at the output, on the accepted stream
  logic              open_r;
  logic [SLOT_W-1:0] open_slot_r;
  logic              accept;
  logic              op_hold;
  logic              accumulate;
  logic              bare_read;
  logic [SLOT_W-1:0] out_slot;
  logic [LANE_W-1:0] out_lane;

  assign accept = o_op_valid && i_op_ready;
  assign op_hold = o_op_valid && !i_op_ready;

  // a first read after a failed check has no lane
  assign bare_read = accept && (o_op.kind == XOP_FETCH) && (o_op.grp.valid == '0);
  assign accumulate = accept && (o_op.kind == XOP_FETCH || o_op.kind == XOP_SLOT)
                      && (o_op.grp.valid != '0);

  always_comb begin
    out_slot = '0;
    out_lane = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (o_op.grp.valid[lane]) begin
        out_slot = o_op.grp.slot[lane];
        out_lane = LANE_W'(lane);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      open_r      <= 1'b0;
      open_slot_r <= '0;
    end else if (accumulate) begin
      open_r      <= 1'b1;
      open_slot_r <= out_slot;
    end else if (accept && (o_op.kind == XOP_STORE || o_op.kind == XOP_TEST)) begin
      open_r <= 1'b0;
    end
  end

  // Operations made by the generator
  logic made;
  assign made = req_free && req_valid_nxt;

  a_op_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_hold |=> o_op_valid && $stable(o_op));

  a_binary_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accumulate |-> $onehot(o_op.grp.valid));

  a_lane_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accumulate |-> out_slot[LANE_W-1:0] == out_lane);

  a_first_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accumulate && !open_r |-> (o_op.grp.load == o_op.grp.valid));

  a_later_accumulates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accumulate && open_r |-> (o_op.grp.load == '0) && (out_slot == open_slot_r));

  a_bare_read_after_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bare_read |-> halt_r && o_op.crc && !o_op.chain);

  a_close_ends_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && (o_op.kind == XOP_STORE || o_op.kind == XOP_TEST)
    |-> open_r && (o_op.src_slot == open_slot_r));

  a_entry_closed_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && o_op.kind == XOP_END && !i_err && !halt_r |-> !open_r);

  a_test_check_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && o_op.kind == XOP_TEST |-> i_job.flags.check && i_phase == PH_DATA);

  a_no_store_after_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && halt_r |-> req_nxt.kind != XOP_STORE);

  a_test_after_halt_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && halt_r && req_nxt.kind == XOP_TEST |-> keep_valid_r && req_nxt.stripe == keep_stripe_r);

  a_drain_first_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made && !keep_entry |-> (req_nxt.kind == XOP_END)
                            || (i_job.flags.trailers && req_nxt.kind == XOP_FETCH
                                && req_nxt.base == BASE_BLOCK && req_nxt.crc));

  a_halt_check_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    halt_r |-> i_job.flags.check && i_phase == PH_DATA);

  a_no_nested_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && (o_op.kind == XOP_COPY || o_op.kind == XOP_BITMAP) |-> !open_r);

  a_close_pend_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_pend_r |-> i_phase == PH_DATA);

  // The split sums against whole products
  logic [ADDR_W-1:0] addr_whole;
  logic [ADDR_W-1:0] dest_whole;

  assign addr_whole = mul_r.base + ADDR_W'(mul_r.op.offset)
                      + ADDR_W'(PROD_W'(mul_r.op.index) * PROD_W'(i_job.stride));
  assign dest_whole = mul_r.dest_base + ADDR_W'(PROD_W'(mul_r.op.dest_index) * PROD_W'(i_job.stride));

  a_addr_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid_r |-> addr_sum == addr_whole);

  a_dest_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid_r |-> dest_sum == dest_whole);

  // Only a COPY has a destination, so the others sum to zero there
  a_dest_copy_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid_r && req_r.kind != XOP_COPY |-> req_r.dest_index == '0);

endmodule
