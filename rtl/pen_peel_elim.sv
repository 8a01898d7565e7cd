// ============================================================================
// pen_peel_elim.sv : elimination walks after peeling with inactivation
// ============================================================================

module pen_peel_elim
  import pen_pkg::*;
  import pen_peel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // sequencing
    input  logic               i_go,
    input  logic               i_cut,
    input  logic               i_stop,
    input  logic [ PROF_W-1:0] i_slot,
    input  logic [  CNT_W-1:0] i_m,
    input  logic [    REC_W:0] i_rec_first,
    input  logic [    REC_W:0] i_rec_len,
    input  logic [INACT_W-1:0] i_inact,
    output logic               o_done,
    output logic               o_idle,
    output logic               o_err,
    output logic [  CNT_W-1:0] o_resolved,
    output logic [INACT_W-1:0] o_rank,

    // unit vectors of inactivations during peeling
    input  logic       i_unit_valid,
    input  inact_cmd_t i_unit,
    output logic       o_unit_ready,

    // record reads
    output logic             o_rec_valid,
    output logic [REC_W-1:0] o_rec_index,
    input  rec_t             i_rec_rsp,
    input  logic             i_rec_rsp_ecc,

    // check state reads
    output logic                   o_chk_valid,
    output logic       [IDX_W-1:0] o_chk_index,
    input  logic                   i_chk_ready,
    input  logic                   i_chk_rsp_valid,
    input  logic       [IDX_W-1:0] i_chk_rsp_index,
    // verilator lint_off UNUSEDSIGNAL
    // The leftover pass needs only the touched bit and the count.
    input  chk_state_t             i_chk_rsp,
    // verilator lint_on UNUSEDSIGNAL

    // variable state reads and writes
    output logic                o_var_rd_valid,
    output logic    [IDX_W-1:0] o_var_rd_index,
    input  vstate_t             i_var_rsp,
    input  logic                i_var_rsp_ecc,
    output logic                o_var_wr_valid,
    output logic    [IDX_W-1:0] o_var_wr_index,
    output vstate_t             o_var_wr_state,

    // row list lookups
    output logic    o_row_req_valid,
    output lk_req_t o_row_req,
    input  logic    i_row_req_ready,
    input  logic    i_row_rsp_valid,
    input  lk_rsp_t i_row_rsp,
    output logic    o_row_rsp_ready,

    // pen_inact and pen_dense
    output logic                      o_cmd_valid,
    output inact_cmd_t                o_cmd,
    input  logic                      i_cmd_ready,
    input  logic                      i_inact_idle,
    input  logic        [INACT_W-1:0] i_rank,
    input  logic                      i_test_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The touched bit is for a RESUME.
    input  dense_test_t               i_test,
    // verilator lint_on UNUSEDSIGNAL
    output logic                      o_dq_valid,
    output logic        [  COL_W-1:0] o_dq_index,
    input  logic                      i_dq_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The transform and source check are for the data phase.
    input  dense_info_t               i_dq_rsp
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned SRC_DEPTH = 4;
  localparam int unsigned SRC_CNT_W = $clog2(SRC_DEPTH + 1);
  localparam int unsigned TAG_DEPTH = 4;
  localparam int unsigned TAG_CNT_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned ITEM_DEPTH = 4;
  localparam int unsigned ITEM_CNT_W = $clog2(ITEM_DEPTH + 1);
  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned CMD_CNT_W = $clog2(CMD_DEPTH + 1);
  localparam int unsigned TEST_DEPTH = 4;
  localparam int unsigned TEST_CNT_W = $clog2(TEST_DEPTH + 1);

  typedef struct packed {
    logic [IDX_W-1:0] index;
    logic [IDX_W-1:0] key;
    logic             determined;
    logic             pivot;
  } src_t;

  typedef struct packed {
    logic [IDX_W-1:0] key;
    logic             left;
  } row_tag_t;

  typedef struct packed {
    logic [IDX_W-1:0] index;
    vstate_t          state;
  } word_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // sequencing
  elim_step_e                  step_r;
  elim_step_e                  step_nxt;
  logic                        cut_r;
  logic       [     CNT_W-1:0] walk_r;
  logic       [     CNT_W-1:0] walk_nxt;
  logic       [     CNT_W-1:0] walk_end_r;
  logic       [     CNT_W-1:0] walk_end_nxt;
  logic       [   INACT_W-1:0] inact_r;
  logic       [   INACT_W-1:0] dense_rank_r;
  logic                        inact_idle_r;
  logic       [   INACT_W-1:0] rank_r;
  logic       [   INACT_W-1:0] rank_nxt;
  logic       [     CNT_W-1:0] resolved_r;
  logic       [     CNT_W-1:0] resolved_nxt;
  logic                        rank_full;
  logic                        walk_done;
  logic                        pipe_idle;
  logic                        step_end;
  logic                        done_r;
  logic                        done_nxt;
  logic                        record_step;

  // source reads
  logic                        src_issue;
  logic                        src_s1_r;
  logic                        src_s2_r;
  logic                        dq_s1_r;
  logic                        src_push;
  src_t                        src_in;
  logic                        src_valid;
  src_t                        src_head;
  logic       [ SRC_CNT_W-1:0] src_free;
  logic                        src_pop;

  // row lookups
  logic                        row_step;
  logic                        row_load;
  logic                        row_drop;
  logic                        row_req_valid_r;
  lk_req_t                     row_req_r;
  logic                        tag_valid;
  row_tag_t                    tag_head;
  logic       [ TAG_CNT_W-1:0] tag_free;
  logic                        tag_pop;
  logic                        half_r;
  logic                        half_nxt;
  logic                        rsp_take;
  logic                        rsp_end;
  logic                        rsp_term;

  // variable stage
  logic                        item_push;
  var_item_t                   item_in;
  logic                        item_valid;
  var_item_t                   item_head;
  logic       [ITEM_CNT_W-1:0] item_free;
  logic                        item_issue;
  logic                        v1_valid_r;
  var_item_t                   v1_item_r;
  logic                        v2_valid_r;
  var_item_t                   v2_item_r;
  logic                        v2_ok;
  logic       [ CMD_CNT_W-1:0] in_flight;

  // commands
  logic                        cmd_push;
  inact_cmd_t                  cmd_in;
  logic       [ CMD_CNT_W-1:0] cmd_free;
  logic                        cmd_empty;

  // tests and writes
  logic       [TEST_CNT_W-1:0] tests_r;
  logic       [TEST_CNT_W-1:0] tests_nxt;
  logic                        word_push;
  logic                        word_valid;
  word_t                       word_head;
  logic                        wr_valid_r;
  logic                        wr_valid_nxt;
  logic       [     IDX_W-1:0] wr_index_r;
  logic       [     IDX_W-1:0] wr_index_nxt;
  vstate_t                     wr_state_r;
  vstate_t                     wr_state_nxt;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  assign record_step = (step_r == EL_VEC) || (step_r == EL_SWEEP) || (step_r == EL_CUT);
  assign row_step = (step_r == EL_VEC) || (step_r == EL_LEFT);
  assign rank_full = (dense_rank_r == inact_r);
  assign walk_done = (walk_r == walk_end_r) || ((step_r == EL_LEFT) && rank_full);

  assign pipe_idle = !src_s1_r && !src_s2_r && !dq_s1_r && !src_valid && !row_req_valid_r
                     && !tag_valid && !item_valid && !v1_valid_r && !v2_valid_r && cmd_empty
                     && !wr_valid_r && (tests_r == '0) && !word_valid;

  // The rank of pen_dense is registered before any use, to keep its input
  // path short. A step therefore ends only once pen_inact and pen_dense have
  // been idle for two cycles, when the registered rank holds the last row.
  assign step_end = (step_r != EL_IDLE) && walk_done && pipe_idle && i_inact_idle
                    && inact_idle_r && !i_stop;

  always_comb begin
    step_nxt     = step_r;
    walk_nxt     = walk_r + CNT_W'(src_issue);
    walk_end_nxt = walk_end_r;
    rank_nxt     = rank_r;
    done_nxt     = 1'b0;
    if (i_go) begin
      step_nxt     = i_cut ? EL_CUT : EL_VEC;
      walk_nxt     = CNT_W'(i_rec_first);
      walk_end_nxt = CNT_W'(i_rec_len);
      rank_nxt     = '0;
    end else if (i_stop) begin
      step_nxt = EL_IDLE;
    end else if (step_end) begin
      unique case (step_r)
        EL_VEC: begin
          step_nxt     = EL_LEFT;
          walk_nxt     = '0;
          walk_end_nxt = i_m;
        end
        EL_LEFT: begin
          rank_nxt = dense_rank_r;
          if (dense_rank_r < inact_r) begin
            step_nxt     = EL_SWEEP;
            walk_nxt     = CNT_W'(i_rec_first);
            walk_end_nxt = CNT_W'(i_rec_len);
          end else begin
            step_nxt     = EL_FINAL;
            walk_nxt     = '0;
            walk_end_nxt = CNT_W'(inact_r);
          end
        end
        EL_SWEEP: begin
          step_nxt     = EL_FINAL;
          walk_nxt     = '0;
          walk_end_nxt = CNT_W'(inact_r);
        end
        default: begin
          step_nxt = EL_IDLE;
          done_nxt = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r       <= EL_IDLE;
      walk_r       <= '0;
      walk_end_r   <= '0;
      rank_r       <= '0;
      done_r       <= 1'b0;
      cut_r        <= 1'b0;
      inact_r      <= '0;
      dense_rank_r <= '0;
      inact_idle_r <= 1'b0;
    end else begin
      dense_rank_r <= i_rank;
      inact_idle_r <= i_inact_idle;
      step_r       <= step_nxt;
      walk_r       <= walk_nxt;
      walk_end_r   <= walk_end_nxt;
      rank_r       <= rank_nxt;
      done_r       <= done_nxt;
      if (i_go) begin
        cut_r   <= i_cut;
        inact_r <= i_inact;
      end
    end
  end

  assign o_done = done_r;
  assign o_rank = cut_r ? '0 : rank_r;
  assign o_resolved = resolved_r;

  // ==========================================================================
  // Source reads: record, check state or elimination result
  // ==========================================================================

  // Every read has a place in the source FIFO before it is issued, because
  // none of the three answers can be held back.
  assign src_issue = (step_r != EL_IDLE) && !i_stop && !walk_done
                     && (src_free > SRC_CNT_W'(src_s1_r) + SRC_CNT_W'(src_s2_r) + SRC_CNT_W'(dq_s1_r))
                     && ((step_r != EL_LEFT) || i_chk_ready);

  assign o_rec_valid = src_issue && record_step;
  assign o_rec_index = REC_W'(walk_r);
  assign o_chk_valid = src_issue && (step_r == EL_LEFT);
  assign o_chk_index = IDX_W'(walk_r);
  assign o_dq_valid = src_issue && (step_r == EL_FINAL) && i_rst_n;
  assign o_dq_index = COL_W'(walk_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_s1_r <= 1'b0;
      src_s2_r <= 1'b0;
      dq_s1_r  <= 1'b0;
    end else begin
      src_s1_r <= src_issue && (step_r != EL_FINAL);
      src_s2_r <= src_s1_r;
      dq_s1_r  <= o_dq_valid;
    end
  end

  always_comb begin
    src_push = 1'b0;
    src_in   = '0;
    if (src_s2_r && record_step) begin
      src_push     = !i_rec_rsp_ecc && !i_stop;
      src_in.index = (step_r == EL_VEC) ? i_rec_rsp.chk_index : i_rec_rsp.var_index;
      src_in.key   = i_rec_rsp.var_index;
    end else if (i_chk_rsp_valid) begin
      src_push     = i_chk_rsp.touched && (i_chk_rsp.count == '0) && !i_stop;
      src_in.index = i_chk_rsp_index;
      src_in.key   = i_chk_rsp_index;
    end else if (dq_s1_r) begin
      src_push          = !i_stop;
      src_in.index      = i_dq_rsp.var_index;
      src_in.determined = i_dq_rsp.determined;
      src_in.pivot      = i_dq_rsp.pivot;
    end
  end

  pen_fifo #(
      .WIDTH($bits(src_t)),
      .DEPTH(SRC_DEPTH)
  ) u_src_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_go || i_stop),
      .i_push (src_push),
      .i_data (src_in),
      .i_pop  (src_pop),
      .o_valid(src_valid),
      .o_data (src_head),
      .o_empty(),
      .o_full (),
      .o_free (src_free)
  );

  // ==========================================================================
  // Row lookups of the vector and leftover passes
  // ==========================================================================

  // Once the rank is full, the rows still queued are dropped unread. The
  // registered rank shows full rank a cycle late, so one more row can be
  // loaded. It reduces to zero in pen_dense and stays residual.
  assign row_drop = src_valid && (step_r == EL_LEFT) && rank_full;
  assign row_load = src_valid && row_step && !row_drop && !i_stop
                    && (!row_req_valid_r || i_row_req_ready) && (tag_free != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_req_valid_r <= 1'b0;
    end else if (row_load) begin
      row_req_valid_r <= 1'b1;
    end else if (i_row_req_ready) begin
      row_req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_load) begin
      row_req_r <= '{slot: i_slot, index: src_head.index};
    end
  end

  assign o_row_req_valid = row_req_valid_r && i_rst_n;
  assign o_row_req       = row_req_r;

  pen_fifo #(
      .WIDTH($bits(row_tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_go),
      .i_push (row_load),
      .i_data ({src_head.key, (step_r == EL_LEFT)}),
      .i_pop  (tag_pop),
      .o_valid(tag_valid),
      .o_data (tag_head),
      .o_empty(),
      .o_full (),
      .o_free (tag_free)
  );

  // The last entry of a list that still gives a TERM is taken in two
  // cycles: the TERM first, then the STORE or ROW that closes the list.
  assign rsp_end = i_row_rsp.last || i_row_rsp.empty;
  assign rsp_term = !i_row_rsp.empty && !i_row_rsp.ecc_error
                    && (tag_head.left || (i_row_rsp.index != tag_head.key));

  always_comb begin
    rsp_take  = 1'b0;
    item_push = 1'b0;
    item_in   = '0;
    half_nxt  = half_r;
    if (tag_valid && i_row_rsp_valid) begin
      if (i_stop) begin
        rsp_take = 1'b1;
        half_nxt = 1'b0;
      end else if (item_free != '0) begin
        if (rsp_term && !half_r) begin
          item_push     = 1'b1;
          item_in.op    = VOP_TERM;
          item_in.index = i_row_rsp.index;
          rsp_take      = !rsp_end;
          half_nxt      = rsp_end;
        end else if (rsp_end) begin
          item_push     = 1'b1;
          item_in.op    = tag_head.left ? VOP_ROW : VOP_STORE;
          item_in.index = tag_head.key;
          rsp_take      = 1'b1;
          half_nxt      = 1'b0;
        end else begin
          rsp_take = 1'b1;
        end
      end
    end

    // items of the record and column walks come straight from the source
    if (src_valid && !row_step && !i_stop && (item_free != '0)) begin
      item_push          = 1'b1;
      item_in.index      = src_head.index;
      item_in.determined = src_head.determined;
      item_in.pivot      = src_head.pivot;
      unique case (step_r)
        EL_SWEEP: item_in.op = VOP_TEST;
        EL_FINAL: item_in.op = VOP_FINAL;
        default:  item_in.op = VOP_CUT;
      endcase
    end
  end

  assign src_pop = row_load || row_drop || (src_valid && !row_step && !i_stop && (item_free != '0));
  assign tag_pop = rsp_take && rsp_end;
  assign o_row_rsp_ready = rsp_take && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= 1'b0;
    end else begin
      half_r <= half_nxt;
    end
  end

  // ==========================================================================
  // Variable stage
  // ==========================================================================

  pen_fifo #(
      .WIDTH($bits(var_item_t)),
      .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_go || i_stop),
      .i_push (item_push),
      .i_data (item_in),
      .i_pop  (item_issue),
      .o_valid(item_valid),
      .o_data (item_head),
      .o_empty(),
      .o_full (),
      .o_free (item_free)
  );

  // A pending write has the RAM port, so the read waits a cycle.
  assign in_flight = CMD_CNT_W'(v1_valid_r) + CMD_CNT_W'(v2_valid_r);
  assign item_issue = item_valid && !i_stop && !wr_valid_r && (cmd_free > in_flight)
                      && ((item_head.op != VOP_TEST) || (tests_r < TEST_CNT_W'(TEST_DEPTH)));

  assign o_var_rd_valid = item_issue && (item_head.op != VOP_ROW) && i_rst_n;
  assign o_var_rd_index = item_head.index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_valid_r <= 1'b0;
      v2_valid_r <= 1'b0;
    end else begin
      v1_valid_r <= item_issue;
      v2_valid_r <= v1_valid_r && !i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    v1_item_r <= item_head;
    v2_item_r <= v1_item_r;
  end

  // An uncorrectable state word gives no command and no write
  assign v2_ok = v2_valid_r && !i_stop && ((v2_item_r.op == VOP_ROW) || !i_var_rsp_ecc);

  always_comb begin
    cmd_push       = 1'b0;
    cmd_in         = '0;
    cmd_in.tag     = v2_item_r.index;
    cmd_in.ordinal = IORD_W'(i_var_rsp.ordinal);
    if (v2_ok) begin
      unique case (v2_item_r.op)
        VOP_TERM: begin
          cmd_in.op = INACT_TERM;
          cmd_push  = i_var_rsp.erased && !i_var_rsp.zero_vec;
        end
        VOP_STORE: begin
          cmd_in.op = INACT_STORE;
          cmd_push  = 1'b1;
        end
        VOP_ROW: begin
          cmd_in.op = INACT_ROW;
          cmd_push  = 1'b1;
        end
        VOP_TEST: begin
          cmd_in.op = INACT_TEST;
          cmd_push  = 1'b1;
        end
        default: begin
        end
      endcase
    end
    if (i_unit_valid && o_unit_ready) begin
      cmd_push = 1'b1;
      cmd_in   = i_unit;
    end
  end

  assign o_unit_ready = (step_r == EL_IDLE) && !v2_valid_r && (cmd_free != '0);

  pen_fifo #(
      .WIDTH($bits(inact_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (cmd_push),
      .i_data (cmd_in),
      .i_pop  (o_cmd_valid && i_cmd_ready),
      .o_valid(o_cmd_valid),
      .o_data (o_cmd),
      .o_empty(cmd_empty),
      .o_full (),
      .o_free (cmd_free)
  );

  // ==========================================================================
  // Determinacy tests and state writes
  // ==========================================================================

  assign word_push = v2_ok && (v2_item_r.op == VOP_TEST);

  pen_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(TEST_DEPTH)
  ) u_word_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_go || i_stop),
      .i_push (word_push),
      .i_data ({v2_item_r.index, i_var_rsp}),
      .i_pop  (i_test_valid && word_valid),
      .o_valid(word_valid),
      .o_data (word_head),
      .o_empty(),
      .o_full (),
      .o_free ()
  );

  always_comb begin
    tests_nxt = tests_r;
    if (i_go || i_stop) begin
      tests_nxt = '0;
    end else begin
      tests_nxt = tests_r + TEST_CNT_W'(item_issue && (item_head.op == VOP_TEST))
                  - TEST_CNT_W'(i_test_valid && (tests_r != '0));
    end
  end

  always_comb begin
    wr_valid_nxt = 1'b0;
    wr_index_nxt = v2_item_r.index;
    wr_state_nxt = i_var_rsp;
    resolved_nxt = resolved_r;
    if (i_go) begin
      resolved_nxt = CNT_W'(i_cut ? i_rec_first : i_rec_len);
    end else if (v2_ok && (v2_item_r.op == VOP_FINAL)) begin
      wr_valid_nxt          = 1'b1;
      wr_state_nxt.resolved = v2_item_r.determined;
      wr_state_nxt.zero_vec = !v2_item_r.pivot;
      resolved_nxt          = resolved_r + CNT_W'(v2_item_r.determined);
    end else if (v2_ok && (v2_item_r.op == VOP_CUT)) begin
      wr_valid_nxt          = 1'b1;
      wr_state_nxt.resolved = 1'b0;
    end else if (i_test_valid && word_valid && !i_test.determined) begin
      wr_valid_nxt          = 1'b1;
      wr_index_nxt          = word_head.index;
      wr_state_nxt          = word_head.state;
      wr_state_nxt.resolved = 1'b0;
      resolved_nxt          = resolved_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      tests_r    <= '0;
      resolved_r <= '0;
    end else begin
      wr_valid_r <= wr_valid_nxt;
      tests_r    <= tests_nxt;
      resolved_r <= resolved_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_index_r <= wr_index_nxt;
    wr_state_r <= wr_state_nxt;
  end

  assign o_var_wr_valid = wr_valid_r && i_rst_n;
  assign o_var_wr_index = wr_index_r;
  assign o_var_wr_state = wr_state_r;

  // ==========================================================================
  // Status
  // ==========================================================================

  // One pulse a bad word. pen_peel keeps it as the phase's ECC error.
  assign o_err = (v2_valid_r && (v2_item_r.op != VOP_ROW) && i_var_rsp_ecc)
                 || (src_s2_r && record_step && i_rec_rsp_ecc)
                 || (tag_valid && i_row_rsp_valid && i_row_rsp.ecc_error);
  assign o_idle = !src_s1_r && !src_s2_r && !dq_s1_r && !row_req_valid_r && !tag_valid
                  && !v1_valid_r && !v2_valid_r && cmd_empty && !wr_valid_r && i_inact_idle;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_go_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> step_r == EL_IDLE && pipe_idle);

  a_src_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) src_push |-> src_free != '0);

  a_dq_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dq_s1_r |-> i_dq_rsp_valid);

  a_row_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_req_valid && !i_row_req_ready |=> o_row_req_valid && $stable(
      o_row_req
  ));

  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_push |-> cmd_free != '0);

  a_test_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_test_valid && word_valid |-> i_test.tag == word_head.index);

  a_test_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop) i_test_valid |-> word_valid);

  a_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_var_wr_valid |-> !o_var_rd_valid);

  a_rank_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_end && step_r == EL_LEFT |-> dense_rank_r == i_rank);

  // rank never falls in the leftover pass
  a_rank_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_r == EL_LEFT |-> i_rank >= dense_rank_r);

  a_one_write_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(v2_ok && (v2_item_r.op == VOP_FINAL || v2_item_r.op == VOP_CUT) && i_test_valid));

endmodule
