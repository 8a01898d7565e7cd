// ============================================================================
// pen_sched_gen_fv.sv : proof harness of the binary operation generator
// ============================================================================

// pen_sched passes the generator's operations through for every binary job,
// so the data-phase checker is applied here to the generator's output. A
// phase ends when its END is taken.
module pen_sched_gen_fv
  import pen_pkg::*;
  import pen_sched_pkg::*;
#(
    parameter int unsigned MAX_SIZE   = 512,
    parameter int unsigned MAX_STRIDE = 1024,
    parameter int unsigned MAX_SLOTS  = 8
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input job_t                      i_job,
    input logic                      i_start,
    input phase_e                    i_phase,
    input logic                      i_check,
    input logic                      i_failed,
    input logic                      i_unknown,
    input logic                      i_err,
    input logic       [STRIPE_W-1:0] i_last_stripe,
    input logic       [ BEATS_W-1:0] i_last_beats,
    input logic       [ BEATS_W-1:0] i_seg_beats,
    input logic       [     REC_W:0] i_rec_first,
    input logic       [   IDX_W-1:0] i_erased,
    input logic       [   IDX_W-1:0] i_rank,
    input logic                      i_dense,
    input logic                      i_check_failed,
    input logic                      i_tok_valid,
    input token_t                    i_tok,
    input logic                      i_var_valid,
    input var_entry_t                i_var,
    input logic                      i_op_ready
);

  // verilog_format: off
  localparam int unsigned SUM_W = 32;
  // verilog_format: on

  /* verilator lint_off PROCASSINIT */
  logic first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ==========================================================================
  // Unit and the data-phase program checker on its output
  // ==========================================================================

  logic op_valid;
  xop_t op;
  logic tok_pop;
  logic end_taken;

  pen_sched_gen u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job         (i_job),
      .i_start       (i_start),
      .i_phase       (i_phase),
      .i_check       (i_check),
      .i_failed      (i_failed),
      .i_unknown     (i_unknown),
      .i_err         (i_err),
      .i_last_stripe (i_last_stripe),
      .i_last_beats  (i_last_beats),
      .i_seg_beats   (i_seg_beats),
      .i_rec_first   (i_rec_first),
      .i_erased      (i_erased),
      .i_dense       (i_dense),
      .i_check_failed(i_check_failed),
      .o_halt        (),
      .o_keep_valid  (),
      .o_keep_stripe (),
      .i_tok_valid   (i_tok_valid),
      .i_tok         (i_tok),
      .o_tok_pop     (tok_pop),
      .i_var_valid   (i_var_valid),
      .i_var         (i_var),
      .o_var_pop     (),
      .o_op_valid    (op_valid),
      .o_op          (op),
      .i_op_ready    (i_op_ready),
      .o_recovered   (),
      .o_restored    (),
      .o_unrecovered (),
      .o_incomplete  ()
  );

  assign end_taken = op_valid && i_op_ready && (op.kind == XOP_END);

  pen_sched_sva u_sched_sva (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_job     (i_job),
      .i_start   (i_start),
      .i_phase   (i_phase),
      .i_done    (end_taken),
      .i_op_valid(op_valid),
      .i_op      (op)
  );

  // ==========================================================================
  // Phase inputs held from the start, tokens seen
  // ==========================================================================

  logic                open;
  logic                data;
  logic                head_seen_r;
  logic                end_seen_r;
  logic [STRIPE_W-1:0] last_stripe_r;
  logic [ BEATS_W-1:0] last_beats_r;
  logic [ BEATS_W-1:0] seg_beats_r;
  logic [   IDX_W-1:0] erased_r;
  logic [   IDX_W-1:0] rank_r;
  logic                check_r;
  logic [     REC_W:0] rec_first_r;
  logic                dense_r;

  assign open = u_sched_sva.open_r;
  assign data = open && (u_sched_sva.phase_r == PH_DATA);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_seen_r   <= 1'b0;
      end_seen_r    <= 1'b0;
      last_stripe_r <= '0;
      last_beats_r  <= '0;
      seg_beats_r   <= '0;
      erased_r      <= '0;
      rank_r        <= '0;
      check_r       <= 1'b0;
      rec_first_r   <= '0;
      dense_r       <= 1'b0;
    end else begin
      if (tok_pop && (i_tok.kind == TOK_HEAD)) begin
        head_seen_r <= 1'b1;
      end
      if (tok_pop && (i_tok.kind == TOK_END)) begin
        end_seen_r <= 1'b1;
      end
      if (i_start) begin
        head_seen_r   <= 1'b0;
        end_seen_r    <= 1'b0;
        last_stripe_r <= i_last_stripe;
        last_beats_r  <= i_last_beats;
        seg_beats_r   <= i_seg_beats;
        erased_r      <= i_erased;
        rank_r        <= i_rank;
        check_r       <= i_check;
        rec_first_r   <= i_rec_first;
        dense_r       <= i_dense;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic head_read;

  assign head_read = (i_tok.kind == TOK_HEAD) && (i_tok.walk != WALK_SYND)
                     && (i_tok.walk != WALK_RESID);

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      // one phase at a time, its inputs held
      if (i_start) begin
        assume (!open);
      end
      if (open && !i_start) begin
        assume (i_job == u_sched_sva.job_r);
        assume (i_phase == u_sched_sva.phase_r);
        assume ((i_last_stripe == last_stripe_r) && (i_last_beats == last_beats_r)
                && (i_seg_beats == seg_beats_r) && (i_erased == erased_r) && (i_rank == rank_r)
                && (i_check == check_r) && (i_rec_first == rec_first_r) && (i_dense == dense_r));
      end

      // a binary CHECK DECODE whose scratch area passed the job queue's check
      assume (i_job.flags.check && (i_job.kind != KIND_RS) && (i_job.opcode == OPC_DECODE));
      assume (i_phase != PH_BITMAP_CHECK);
      assume (!i_check || (i_phase == PH_BITMAP));
      assume ((i_job.seg_size[3:0] == '0) && (i_job.seg_size != '0));
      assume (i_job.seg_size <= SIZE_W'(MAX_SIZE));
      assume ((i_job.stride[3:0] == '0) && (STRIDE_W'(i_job.seg_size) <= i_job.stride));
      assume (i_job.stride <= STRIDE_W'(MAX_STRIDE));
      assume (i_job.scratch_slots <= 16'(MAX_SLOTS));
      assume ((i_last_beats != '0) && (i_last_beats <= BEATS_W'(STRIPE_BEATS)));
      assume ((SUM_W'(i_last_stripe) * 256 + SUM_W'(i_last_beats) * 16) == SUM_W'(i_job.seg_size));
      assume ((SUM_W'(i_erased) + SUM_W'(i_rank)) <= SUM_W'(i_job.scratch_slots));
      assume ((SUM_W'(i_erased) + SUM_W'(i_rank)) < (SUM_W'(1) << IDX_W));
      assume ((42'(i_job.scratch_base) + 42'(i_job.scratch_slots) * 42'(i_job.stride))
              <= (42'(1) << ADDR_W));

      // The walk sends a head before the members of an entry, nothing after
      // its END, stripes of the segment, syndromes below the rank, and the
      // variable state of every entry target, an erased variable
      if (i_tok_valid) begin
        assume (open && !i_start && !end_seen_r);
        assume (i_tok.stripe <= last_stripe_r);
        assume (head_seen_r || (i_tok.kind == TOK_HEAD) || (i_tok.kind == TOK_END)
                || (u_sched_sva.phase_r != PH_DATA));
      end
      if (i_tok_valid && (i_tok.kind == TOK_HEAD) && (i_tok.walk == WALK_SYND)) begin
        assume (IDX_W'(i_tok.entry) < i_rank);
      end
      if (i_tok_valid && head_read) begin
        assume (i_tok.read);
      end
      if (i_tok_valid && head_read && i_var_valid) begin
        assume (i_var.state.ordinal < ORD_W'(i_erased));
      end
    end
  end

  // ==========================================================================
  // Invariants of the generator's registers
  // ==========================================================================

  logic [IDX_W-1:0] bound;
  logic             req_store;
  logic             mul_store;
  logic             req_end;
  logic             mul_end;
  logic             out_end;

  assign bound     = erased_r + rank_r;
  assign req_store = u_dut.req_valid_r && (u_dut.req_r.kind == XOP_STORE);
  assign mul_store = u_dut.mul_valid_r && (u_dut.mul_r.op.kind == XOP_STORE);
  assign req_end   = u_dut.req_valid_r && (u_dut.req_r.kind == XOP_END);
  assign mul_end   = u_dut.mul_valid_r && (u_dut.mul_r.op.kind == XOP_END);
  assign out_end   = u_dut.out_valid_r && (u_dut.out_r.kind == XOP_END);

  // partial products of the index in the multiply stage
  logic [PARTS-1:0][PART_W-1:0] mul_parts;
  logic [IDX_W-1:0]             mul_index;

  assign mul_index = u_dut.mul_r.op.index;
  assign mul_parts[0] = PART_W'(mul_index[HALF_W-1:0]) * PART_W'(i_job.stride[STRIDE_HALF_W-1:0]);
  assign mul_parts[1] = PART_W'(mul_index[HALF_W-1:0])
                        * PART_W'(i_job.stride[STRIDE_W-1:STRIDE_HALF_W]);
  assign mul_parts[2] = PART_W'(mul_index[IDX_W-1:HALF_W])
                        * PART_W'(i_job.stride[STRIDE_HALF_W-1:0]);
  assign mul_parts[3] = PART_W'(mul_index[IDX_W-1:HALF_W])
                        * PART_W'(i_job.stride[STRIDE_W-1:STRIDE_HALF_W]);

  h_gen_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open || !(u_dut.req_valid_r || u_dut.mul_valid_r || u_dut.out_valid_r || u_dut.close_pend_r));

  h_gen_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(end_seen_r && open) || req_end || mul_end || out_end);

  h_gen_end_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(out_end && (u_dut.mul_valid_r || u_dut.req_valid_r))
      && !(mul_end && u_dut.req_valid_r));

  h_gen_end_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(req_end || mul_end || out_end) || (open && end_seen_r));

  h_gen_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(data && head_seen_r)
      || ((u_dut.ent_stripe_r <= last_stripe_r)
          && ((u_dut.ent_walk_r == WALK_RESID)
              || ((u_dut.ent_home_base_r == BASE_SCRATCH) && (u_dut.ent_home_index_r < bound)))));

  h_gen_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !u_dut.close_pend_r || (data && head_seen_r && !end_seen_r));

  h_gen_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !req_store
      || (data && (u_dut.req_r.base == BASE_SCRATCH) && (u_dut.req_r.index < bound)
          && (u_dut.req_r.beats != '0)
          && ((SUM_W'(u_dut.req_r.offset) + SUM_W'(u_dut.req_r.beats) * 16)
              <= SUM_W'(i_job.seg_size))));

  h_gen_mul :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !mul_store
      || (data && (u_dut.mul_r.op.base == BASE_SCRATCH) && (u_dut.mul_r.op.index < bound)
          && (u_dut.mul_r.op.beats != '0)
          && ((SUM_W'(u_dut.mul_r.op.offset) + SUM_W'(u_dut.mul_r.op.beats) * 16)
              <= SUM_W'(i_job.seg_size))
          && (u_dut.mul_r.base == i_job.scratch_base) && (u_dut.mul_r.prod == mul_parts)));

  h_gen_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((u_dut.req_valid_r && (u_dut.req_r.kind == XOP_COPY))
        || (u_dut.mul_valid_r && (u_dut.mul_r.op.kind == XOP_COPY)))
      || (open && (u_sched_sva.phase_r == PH_COMMIT)));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_gen_store :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      op_valid && (op.kind == XOP_STORE) && (u_sched_sva.phase_r == PH_DATA));

  c_gen_store_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      op_valid && (op.kind == XOP_STORE) && op.last_stripe && (i_last_stripe != '0));

  c_gen_copy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) op_valid && (op.kind == XOP_COPY));

endmodule
