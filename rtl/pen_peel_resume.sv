// ============================================================================
// pen_peel_resume.sv : structure phase of a RESUME from an ELIM image
// ============================================================================

module pen_peel_resume
  import pen_pkg::*;
  import pen_peel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // sequencing
    input  logic               i_go,
    input  logic               i_stop,
    input  logic [  CNT_W-1:0] i_n,
    input  logic [  CNT_W-1:0] i_k,
    input  logic               i_crc_erase,
    input  logic [INACT_W-1:0] i_inact,
    output logic               o_done,
    output logic               o_idle,
    output logic               o_err,

    // arrival bitmap beats, held by the intake
    input  logic              i_beat_valid,
    input  logic [DATA_W-1:0] i_beat,
    output logic              o_beat_take,

    // variable state
    output logic                o_var_rd_valid,
    output logic    [IDX_W-1:0] o_var_rd_index,
    input  vstate_t             i_var_rsp,
    input  logic                i_var_rsp_ecc,
    output logic                o_var_wr_valid,
    output logic    [IDX_W-1:0] o_var_wr_index,
    output vstate_t             o_var_wr_state,

    // failed-segment store
    output logic             o_fail_rd_valid,
    output logic [IDX_W-1:0] o_fail_rd_index,
    input  logic             i_fail_rsp,

    // arrival and touched lists in the record
    output logic             o_list_valid,
    output logic [REC_W-1:0] o_list_addr,
    output rec_t             o_list,
    output logic             o_rec_rd_valid,
    output logic [REC_W-1:0] o_rec_rd_index,
    // verilator lint_off UNUSEDSIGNAL
    // Only the variable of an arrival list entry is read back.
    input  rec_t             i_rec_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             i_rec_rsp_ecc,

    // pen_inact and pen_dense
    output logic                      o_col_valid,
    output logic        [  COL_W-1:0] o_col,
    output logic                      o_cmd_valid,
    output inact_cmd_t                o_cmd,
    input  logic                      i_cmd_ready,
    input  logic                      i_inact_idle,
    input  logic        [INACT_W-1:0] i_rank,
    input  logic                      i_test_valid,
    input  dense_test_t               i_test,
    output logic                      o_dq_valid,
    output logic        [  COL_W-1:0] o_dq_index,
    input  logic                      i_dq_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the check of a pivot source is needed here.
    input  dense_info_t               i_dq_rsp,
    // verilator lint_on UNUSEDSIGNAL

    // result
    output resume_sum_t             o_sum,
    output logic        [CNT_W-1:0] o_erased,
    output logic        [CNT_W-1:0] o_erased_source,
    output logic        [CNT_W-1:0] o_resolved
);

  localparam int unsigned BEAT_W = $clog2(DATA_W);
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = DATA_W / CHUNK_W;
  localparam int unsigned CHUNK_IDX_W = $clog2(CHUNKS);
  localparam int unsigned CHUNK_BIT_W = $clog2(CHUNK_W);
  localparam int unsigned WORD_DEPTH = 4;
  localparam int unsigned WORD_CNT_W = $clog2(WORD_DEPTH + 1);
  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned CMD_CNT_W = $clog2(CMD_DEPTH + 1);
  localparam int unsigned TEST_DEPTH = 8;
  localparam int unsigned TEST_CNT_W = $clog2(TEST_DEPTH + 1);
  localparam int unsigned LIST_DEPTH = 4;
  localparam int unsigned LIST_CNT_W = $clog2(LIST_DEPTH + 1);
  localparam int unsigned SRC_DEPTH = 4;
  localparam int unsigned SRC_CNT_W = $clog2(SRC_DEPTH + 1);
  localparam int unsigned WORD_BITS = $bits(rsm_word_t);
  localparam int unsigned CMD_BITS = 1 + IORD_W + IDX_W;
  localparam int unsigned PEND_BITS = $bits(rsm_test_t);
  localparam int unsigned RES_BITS = $bits(dense_test_t);
  localparam int unsigned LIST_BITS = IDX_W + 1;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // sequencing
  rsm_step_e                      step_r;
  rsm_step_e                      step_nxt;
  logic                           phase_r;
  logic                           done_r;
  logic                           done_nxt;
  logic        [       CNT_W-1:0] n_r;
  logic        [       CNT_W-1:0] k_r;
  logic                           crc_erase_r;
  logic        [     INACT_W-1:0] inact_r;
  logic        [     INACT_W-1:0] col_r;
  logic        [     INACT_W-1:0] pivots_r;
  logic        [     INACT_W-1:0] dense_rank_r;
  logic                           inact_idle_r;
  logic                           clear;
  logic                           arrive_end;
  logic                           settle_end;
  logic                           source_end;
  logic                           sweep_end;

  // bitmap scan
  logic        [       CNT_W-1:0] beats_total_r;
  logic        [       CNT_W-1:0] beats_r;
  logic        [       CNT_W-1:0] base_r;
  logic        [       CNT_W-1:0] remain_r;
  logic        [      DATA_W-1:0] scan_r;
  logic                           scan_valid_r;
  logic        [      DATA_W-1:0] keep;
  logic        [ CHUNK_IDX_W-1:0] chunk_r;
  logic        [     CHUNK_W-1:0] chunk;
  logic        [     CHUNK_W-1:0] below;
  logic        [     CHUNK_W-1:0] lowest;
  logic                           chunk_empty;
  logic                           chunk_next;
  logic                           onehot_valid_r;
  logic        [     CHUNK_W-1:0] onehot_r;
  logic        [CNT_W-BEAT_W-1:0] onehot_base_r;
  logic        [ CHUNK_IDX_W-1:0] onehot_chunk_r;
  logic        [ CHUNK_BIT_W-1:0] onehot_bit;
  logic                           index_load;
  logic                           beat_load;
  logic                           pick;
  logic                           pick_valid_r;
  logic        [       IDX_W-1:0] pick_index_r;

  // variable state reads
  logic                           rd_arrive;
  logic                           rd_sweep;
  logic                           rd_s1_r;
  logic                           rd_s2_r;
  logic        [       IDX_W-1:0] rd_index_s1_r;
  logic        [       IDX_W-1:0] rd_index_s2_r;
  logic        [       CNT_W-1:0] sweep_r;
  rsm_word_t                      word_in;
  logic                           word_valid;
  rsm_word_t                      word_head;
  logic        [  WORD_CNT_W-1:0] word_free;
  logic                           word_pop;
  logic                           word_room;

  // arrival intake
  logic                           used;
  logic                           open;
  logic                           arrive_take;
  logic        [       CNT_W-1:0] used_r;
  logic        [       CNT_W-1:0] arrivals_r;

  // commands
  logic                           cmd_push;
  logic        [    CMD_BITS-1:0] cmd_in;
  logic        [    CMD_BITS-1:0] cmd_head;
  logic                           cmd_valid;
  logic        [   CMD_CNT_W-1:0] cmd_free;
  logic                           cmd_fire;
  logic        [  TEST_CNT_W-1:0] tests_out_r;

  // sources
  logic                           dq_issue;
  logic                           dq_s1_r;
  logic        [     INACT_W-1:0] dq_r;
  logic                           src_valid;
  logic        [       IDX_W-1:0] src_head;
  logic        [   SRC_CNT_W-1:0] src_free;
  logic                           src_pop;
  logic        [     INACT_W-1:0] src_taken_r;
  logic                           lr_issue;
  logic                           lr_s1_r;
  logic                           lr_s2_r;
  logic        [       CNT_W-1:0] lr_r;
  logic                           list_valid;
  logic        [   LIST_BITS-1:0] list_head;
  logic        [  LIST_CNT_W-1:0] list_free;
  logic                           merge;
  logic                           match;
  logic        [       CNT_W-1:0] merge_r;

  // sweep
  logic                           testable;
  logic                           sweep_take;
  logic                           pend_valid;
  rsm_test_t                      pend_head;
  logic        [  TEST_CNT_W-1:0] pend_free;
  logic                           res_valid;
  dense_test_t                    res_head;
  logic        [  TEST_CNT_W-1:0] res_free;
  logic                           res_take;
  logic        [       CNT_W-1:0] touched_r;
  logic        [       CNT_W-1:0] determined_r;
  logic        [       CNT_W-1:0] erased_r;
  logic        [       CNT_W-1:0] erased_source_r;
  logic        [       CNT_W-1:0] resolved_r;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  // A stop drops every queued item, so nothing of it reaches a later phase.
  // Commands to pen_inact are the exception: once offered they are held
  // until taken, and the phase is idle only when pen_inact has run them.
  assign clear = i_go || i_stop;

  assign arrive_end = (beats_r == beats_total_r) && !scan_valid_r && !onehot_valid_r && !pick_valid_r
                      && !rd_s1_r && !rd_s2_r && !word_valid;

  // The rank is registered before use, so the step ends only once pen_inact
  // and pen_dense have been idle for two cycles.
  assign settle_end = !cmd_valid && i_inact_idle && inact_idle_r;

  assign source_end = (merge_r == arrivals_r);

  assign sweep_end = (sweep_r == n_r) && !rd_s1_r && !rd_s2_r && !word_valid && !pend_valid
                     && !res_valid && !cmd_valid;

  always_comb begin
    step_nxt = step_r;
    done_nxt = 1'b0;
    if (i_go) begin
      step_nxt = RM_COLS;
    end else if (i_stop) begin
      step_nxt = RM_IDLE;
    end else begin
      unique case (step_r)
        RM_IDLE: begin
        end
        RM_COLS: begin
          if (col_r == inact_r) begin
            step_nxt = RM_ARRIVE;
          end
        end
        RM_ARRIVE: begin
          if (arrive_end) begin
            step_nxt = RM_SETTLE;
          end
        end
        RM_SETTLE: begin
          if (settle_end && (arrivals_r == '0)) begin
            step_nxt = RM_SWEEP;
          end else if (settle_end) begin
            step_nxt = RM_SOURCE;
          end
        end
        RM_SOURCE: begin
          if (source_end) begin
            step_nxt = RM_SWEEP;
          end
        end
        RM_SWEEP: begin
          if (sweep_end) begin
            step_nxt = RM_IDLE;
            done_nxt = 1'b1;
          end
        end
        default: begin
          step_nxt = RM_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r       <= RM_IDLE;
      phase_r      <= 1'b0;
      done_r       <= 1'b0;
      dense_rank_r <= '0;
      inact_idle_r <= 1'b0;
      pivots_r     <= '0;
    end else begin
      step_r       <= step_nxt;
      phase_r      <= !i_go && !phase_r;
      done_r       <= done_nxt;
      dense_rank_r <= i_rank;
      inact_idle_r <= i_inact_idle;
      if (i_go) begin
        pivots_r <= '0;
      end else if ((step_r == RM_SETTLE) && settle_end && !i_stop) begin
        pivots_r <= dense_rank_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      n_r           <= i_n;
      k_r           <= i_k;
      crc_erase_r   <= i_crc_erase;
      inact_r       <= i_inact;
      beats_total_r <= (i_n + CNT_W'(DATA_W - 1)) >> BEAT_W;
    end
  end

  // ==========================================================================
  // Inactive columns
  // ==========================================================================

  assign o_col_valid = (step_r == RM_COLS) && !i_stop && (col_r != inact_r) && i_rst_n;
  assign o_col       = COL_W'(col_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_go) begin
      col_r <= '0;
    end else if (o_col_valid) begin
      col_r <= col_r + 1'b1;
    end
  end

  // ==========================================================================
  // Arrival bitmap scan
  // ==========================================================================

  // Bits at n and above are dropped as the beat is loaded.
  always_comb begin
    for (int b = 0; b < DATA_W; b++) begin
      keep[b] = (CNT_W'(b) < remain_r);
    end
  end

  assign beat_load = (step_r == RM_ARRIVE) && !i_stop && !scan_valid_r && i_beat_valid
                     && (beats_r != beats_total_r);
  assign o_beat_take = beat_load;

  // A beat is searched 16 bits at a time, and the index of the lowest set
  // bit is encoded a cycle later. A search over all 128 bits in one cycle
  // became the worst path of the unit.
  assign chunk = scan_r[chunk_r*CHUNK_W+:CHUNK_W];

  always_comb begin
    below = chunk << 1;
    for (int s = 1; s < CHUNK_W; s = s * 2) begin
      below = below | (below << s);
    end
  end

  assign lowest = chunk & ~below;

  always_comb begin
    onehot_bit = '0;
    for (int b = 0; b < CHUNK_W; b++) begin
      if (onehot_r[b]) begin
        onehot_bit = onehot_bit | CHUNK_BIT_W'(b);
      end
    end
  end

  assign chunk_empty = (chunk == '0);
  assign pick = (step_r == RM_ARRIVE) && !i_stop && scan_valid_r && !chunk_empty && !onehot_valid_r;
  assign chunk_next = (step_r == RM_ARRIVE) && !i_stop && scan_valid_r && chunk_empty;
  assign index_load = (step_r == RM_ARRIVE) && !i_stop && onehot_valid_r && !pick_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_go) begin
      scan_valid_r   <= 1'b0;
      onehot_valid_r <= 1'b0;
      pick_valid_r   <= 1'b0;
      beats_r        <= '0;
      base_r         <= '0;
      chunk_r        <= '0;
    end else begin
      if (beat_load) begin
        scan_valid_r <= 1'b1;
        beats_r      <= beats_r + 1'b1;
        chunk_r      <= '0;
      end else if (chunk_next) begin
        chunk_r <= chunk_r + 1'b1;
        if (chunk_r == CHUNK_IDX_W'(CHUNKS - 1)) begin
          scan_valid_r <= 1'b0;
          base_r       <= base_r + CNT_W'(DATA_W);
        end
      end
      if (pick) begin
        onehot_valid_r <= 1'b1;
      end else if (index_load || i_stop) begin
        onehot_valid_r <= 1'b0;
      end
      if (index_load) begin
        pick_valid_r <= 1'b1;
      end else if (rd_arrive || i_stop) begin
        pick_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      remain_r <= i_n;
    end else if (beat_load) begin
      remain_r <= remain_r - CNT_W'(DATA_W);
    end
    if (beat_load) begin
      scan_r <= i_beat & keep;
    end else if (pick) begin
      scan_r[chunk_r*CHUNK_W+:CHUNK_W] <= chunk & ~lowest;
    end
    if (pick) begin
      onehot_r       <= lowest;
      onehot_base_r  <= base_r[CNT_W-1:BEAT_W];
      onehot_chunk_r <= chunk_r;
    end
    if (index_load) begin
      pick_index_r <= IDX_W'({onehot_base_r, onehot_chunk_r, onehot_bit});
    end
  end

  // ==========================================================================
  // Variable state reads
  // ==========================================================================

  // Reads issue in even cycles and writes in odd ones. A read returns two
  // cycles later, so the single RAM port never sees both in one cycle.
  assign word_room = (word_free > WORD_CNT_W'(rd_s1_r) + WORD_CNT_W'(rd_s2_r));

  assign rd_arrive = (step_r == RM_ARRIVE) && !i_stop && !phase_r && pick_valid_r && word_room;
  assign rd_sweep = (step_r == RM_SWEEP) && !i_stop && !phase_r && (sweep_r != n_r) && word_room;

  assign o_var_rd_valid = (rd_arrive || rd_sweep) && i_rst_n;
  assign o_var_rd_index = rd_arrive ? pick_index_r : IDX_W'(sweep_r);
  assign o_fail_rd_valid = rd_arrive && crc_erase_r && i_rst_n;
  assign o_fail_rd_index = pick_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_s1_r <= 1'b0;
      rd_s2_r <= 1'b0;
    end else begin
      rd_s1_r <= o_var_rd_valid;
      rd_s2_r <= rd_s1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_index_s1_r <= o_var_rd_index;
    rd_index_s2_r <= rd_index_s1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_go) begin
      sweep_r <= '0;
    end else if (rd_sweep) begin
      sweep_r <= sweep_r + 1'b1;
    end
  end

  always_comb begin
    word_in           = '0;
    word_in.index     = rd_index_s2_r;
    word_in.word      = i_var_rsp;
    word_in.failed    = crc_erase_r && i_fail_rsp && (step_r == RM_ARRIVE);
    word_in.ecc_error = i_var_rsp_ecc;
  end

  pen_fifo #(
      .WIDTH(WORD_BITS),
      .DEPTH(WORD_DEPTH)
  ) u_word_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_push (rd_s2_r),
      .i_data (word_in),
      .i_pop  (word_pop),
      .o_valid(word_valid),
      .o_data (word_head),
      .o_empty(),
      .o_full (),
      .o_free (word_free)
  );

  assign word_pop = arrive_take || sweep_take;

  // ==========================================================================
  // Arrival intake
  // ==========================================================================

  // An arrival whose word has erased is used unless it failed its CRC in an
  // earlier attempt, and a used one that is open also sends its vector.
  assign used = word_head.word.erased && !word_head.failed;
  assign open = used && !word_head.word.resolved;

  assign arrive_take = (step_r == RM_ARRIVE) && !i_stop && phase_r && word_valid
                       && !word_head.ecc_error && (!open || (cmd_free != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_go) begin
      used_r     <= '0;
      arrivals_r <= '0;
    end else if (arrive_take) begin
      used_r     <= used_r + CNT_W'(used);
      arrivals_r <= arrivals_r + CNT_W'(open);
    end
  end

  // ==========================================================================
  // Commands to pen_inact
  // ==========================================================================

  // A TEST in the sweep, a VROW otherwise
  assign cmd_push = (arrive_take && open) || (sweep_take && testable);
  assign cmd_in   = {(step_r == RM_SWEEP), IORD_W'(word_head.word.ordinal), word_head.index};

  pen_fifo #(
      .WIDTH(CMD_BITS),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (cmd_push),
      .i_data (cmd_in),
      .i_pop  (cmd_fire),
      .o_valid(cmd_valid),
      .o_data (cmd_head),
      .o_empty(),
      .o_full (),
      .o_free (cmd_free)
  );

  // Only the op, ordinal and tag are queued.
  always_comb begin
    o_cmd         = '0;
    o_cmd.op      = cmd_head[CMD_BITS-1] ? INACT_TEST : INACT_VROW;
    o_cmd.ordinal = cmd_head[IDX_W+:IORD_W];
    o_cmd.tag     = cmd_head[IDX_W-1:0];
  end

  assign o_cmd_valid = cmd_valid && i_rst_n;
  assign cmd_fire    = o_cmd_valid && i_cmd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_go) begin
      tests_out_r <= '0;
    end else begin
      tests_out_r <= tests_out_r + TEST_CNT_W'(cmd_fire && (o_cmd.op == INACT_TEST))
                     - TEST_CNT_W'(i_test_valid);
    end
  end

  // ==========================================================================
  // Sources of the arrival rows
  // ==========================================================================

  // Pivot sources are queried in order and the arrival list is read back in
  // order. The sources follow the list order, so a merge of the two names
  // the source of each entry, or none.
  assign dq_issue = (step_r == RM_SOURCE) && !i_stop && (dq_r != pivots_r)
                    && (src_free > SRC_CNT_W'(dq_s1_r));

  assign o_dq_valid = dq_issue && i_rst_n;
  assign o_dq_index = COL_W'(dq_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dq_s1_r <= 1'b0;
      lr_s1_r <= 1'b0;
      lr_s2_r <= 1'b0;
    end else begin
      dq_s1_r <= o_dq_valid;
      lr_s1_r <= o_rec_rd_valid;
      lr_s2_r <= lr_s1_r;
    end
  end

  pen_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(SRC_DEPTH)
  ) u_src_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_push (dq_s1_r),
      .i_data (i_dq_rsp.src_check),
      .i_pop  (src_pop),
      .o_valid(src_valid),
      .o_data (src_head),
      .o_empty(),
      .o_full (),
      .o_free (src_free)
  );

  assign lr_issue = (step_r == RM_SOURCE) && !i_stop && !phase_r && (lr_r != arrivals_r)
                    && (list_free > LIST_CNT_W'(lr_s1_r) + LIST_CNT_W'(lr_s2_r));

  assign o_rec_rd_valid = lr_issue && i_rst_n;
  assign o_rec_rd_index = REC_W'(lr_r);

  pen_fifo #(
      .WIDTH(LIST_BITS),
      .DEPTH(LIST_DEPTH)
  ) u_list_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_push (lr_s2_r),
      .i_data ({i_rec_rsp_ecc, i_rec_rsp.var_index}),
      .i_pop  (merge),
      .o_valid(list_valid),
      .o_data (list_head),
      .o_empty(),
      .o_full (),
      .o_free (list_free)
  );

  assign match = src_valid && (src_head == list_head[IDX_W-1:0]);
  assign merge = (step_r == RM_SOURCE) && !i_stop && phase_r && list_valid && !list_head[IDX_W]
                 && (src_valid || (src_taken_r == pivots_r));
  assign src_pop = merge && match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_go) begin
      dq_r        <= '0;
      lr_r        <= '0;
      merge_r     <= '0;
      src_taken_r <= '0;
    end else begin
      dq_r        <= dq_r + INACT_W'(dq_issue);
      lr_r        <= lr_r + CNT_W'(lr_issue);
      merge_r     <= merge_r + CNT_W'(merge);
      src_taken_r <= src_taken_r + INACT_W'(src_pop);
    end
  end

  // ==========================================================================
  // Sweep
  // ==========================================================================

  assign testable = word_head.word.erased && !word_head.word.resolved;

  assign sweep_take = (step_r == RM_SWEEP) && !i_stop && word_valid && !word_head.ecc_error
                      && (!testable || ((cmd_free != '0) && (pend_free != '0)));

  pen_fifo #(
      .WIDTH(PEND_BITS),
      .DEPTH(TEST_DEPTH)
  ) u_pend_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_push (sweep_take && testable),
      .i_data ({word_head.index, word_head.word}),
      .i_pop  (res_take),
      .o_valid(pend_valid),
      .o_data (pend_head),
      .o_empty(),
      .o_full (),
      .o_free (pend_free)
  );

  // Results have no backpressure. Every one has its test in the pending
  // FIFO, so this FIFO of the same depth never overflows.
  pen_fifo #(
      .WIDTH(RES_BITS),
      .DEPTH(TEST_DEPTH)
  ) u_res_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(clear),
      .i_push (i_test_valid && !i_stop),
      .i_data (i_test),
      .i_pop  (res_take),
      .o_valid(res_valid),
      .o_data (res_head),
      .o_empty(),
      .o_full (),
      .o_free (res_free)
  );

  assign res_take = (step_r == RM_SWEEP) && !i_stop && phase_r && res_valid && pend_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_go) begin
      erased_r        <= '0;
      erased_source_r <= '0;
      resolved_r      <= '0;
      touched_r       <= '0;
      determined_r    <= '0;
    end else begin
      if (sweep_take) begin
        erased_r <= erased_r + CNT_W'(word_head.word.erased);
        erased_source_r <= erased_source_r
                           + CNT_W'(word_head.word.erased && (CNT_W'(word_head.index) < k_r));
      end
      resolved_r <= resolved_r
                    + CNT_W'(sweep_take && word_head.word.erased && word_head.word.resolved)
                    + CNT_W'(res_take && res_head.determined);
      if (res_take) begin
        touched_r    <= touched_r + CNT_W'(res_head.touched);
        determined_r <= determined_r + CNT_W'(res_head.determined);
      end
    end
  end

  // ==========================================================================
  // Variable state and list writes
  // ==========================================================================

  always_comb begin
    o_var_wr_valid = 1'b0;
    o_var_wr_index = word_head.index;
    o_var_wr_state = word_head.word;
    o_var_wr_state.erased = 1'b0;
    if (arrive_take && used) begin
      o_var_wr_valid = 1'b1;
    end else if (res_take && res_head.determined) begin
      o_var_wr_valid          = 1'b1;
      o_var_wr_index          = pend_head.index;
      o_var_wr_state          = pend_head.word;
      o_var_wr_state.resolved = 1'b1;
    end
  end

  always_comb begin
    o_list_valid = 1'b0;
    o_list_addr  = REC_W'(arrivals_r);
    o_list       = '{var_index: word_head.index, chk_index: NO_SOURCE};
    if (arrive_take && open) begin
      o_list_valid = 1'b1;
    end else if (merge) begin
      o_list_valid = 1'b1;
      o_list_addr = REC_W'(merge_r);
      o_list = '{
          var_index: list_head[IDX_W-1:0],
          chk_index: match ? IDX_W'(src_taken_r) : NO_SOURCE
      };
    end else if (res_take && res_head.touched) begin
      o_list_valid = 1'b1;
      o_list_addr  = REC_W'(arrivals_r + touched_r);
      o_list       = '{var_index: pend_head.index, chk_index: IDX_W'(res_head.determined)};
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_done = done_r;
  assign o_idle = !rd_s1_r && !rd_s2_r && !lr_s1_r && !lr_s2_r && !dq_s1_r && (tests_out_r == '0)
                  && !cmd_valid && i_inact_idle;
  assign o_err = (rd_s2_r && i_var_rsp_ecc) || (lr_s2_r && i_rec_rsp_ecc);

  always_comb begin
    o_sum            = '0;
    o_sum.used       = used_r;
    o_sum.arrivals   = arrivals_r;
    o_sum.new_pivots = pivots_r;
    o_sum.touched    = touched_r;
    o_sum.determined = determined_r;
  end

  assign o_erased        = erased_r;
  assign o_erased_source = erased_source_r;
  assign o_resolved      = resolved_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_one_ram_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_var_rd_valid && o_var_wr_valid));

  a_one_record_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_list_valid && o_rec_rd_valid));

  a_word_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_s2_r |-> word_free != '0);

  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_push |-> cmd_free != '0);

  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
      o_cmd
  ));

  a_go_no_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> !cmd_valid);

  a_src_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dq_s1_r |-> src_free != '0);

  a_list_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lr_s2_r |-> list_free != '0);

  a_dq_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dq_s1_r |-> i_dq_rsp_valid);

  a_columns_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |-> col_r == inact_r);

  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_test_valid |-> tests_out_r != '0);

  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_test_valid && !i_stop |-> res_free != '0);

  a_result_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    res_take |-> res_head.tag == pend_head.index);

  a_sources_matched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_r == RM_SOURCE) && source_end |-> src_taken_r == pivots_r && !src_valid);

  a_pivots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pivots_r <= inact_r && CNT_W'(pivots_r) <= arrivals_r);

  a_lists_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_list_valid |-> CNT_W'(o_list_addr) < n_r && arrivals_r + touched_r <= n_r);

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) onehot_valid_r |-> $onehot(onehot_r));

  a_arrivals_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arrive_take && pick_valid_r |-> word_head.index < pick_index_r);

endmodule
