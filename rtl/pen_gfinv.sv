// ============================================================================
// pen_gfinv.sv : RS structure phase and recovery matrix
// ============================================================================

module pen_gfinv
  import pen_pkg::*;
  import pen_gfinv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job control
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the shape, profile and CHECK flag of the job are read
    input  job_t       i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       i_abort,
    input  logic       i_start,
    output logic       o_done,
    output gfinv_res_t o_res,

    // location
    input  logic                 i_locate,
    output loc_res_t             o_loc,
    input  gf_syn_t              i_syn,
    output logic                 o_mark_valid,
    output logic     [IDX_W-1:0] o_mark_seg,

    // variable state reads
    output logic                o_var_req_valid,
    output logic    [IDX_W-1:0] o_var_req,
    input  logic                i_var_req_ready,
    input  logic                i_var_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the erased bit is read
    input  vstate_t             i_var_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                i_var_rsp_ecc,

    // coefficient table reads
    output logic     o_tab_req_valid,
    output tab_req_t o_tab_req,
    input  logic     i_tab_req_ready,
    input  logic     i_tab_rsp_valid,
    input  tab_rsp_t i_tab_rsp,

    // recovery matrix reads
    input  logic     i_m_req_valid,
    input  gfm_req_t i_m_req,
    output logic     o_m_rsp_valid,
    output gfm_rsp_t o_m_rsp,

    output logic [ECC_CNT_W-1:0] o_ecc_ce,
    output logic [ECC_CNT_W-1:0] o_ecc_ue
);

  localparam logic [255:0][GF_W-1:0] GF_INV = gf_inv_table();
  localparam int unsigned VCRED_W = $clog2(VAR_CREDITS + 1);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // job shape
  logic         [                CNT_W-1:0]               n_r;
  logic         [                CNT_W-1:0]               rows;
  logic         [                ROW_W-1:0]               last_row;
  logic         [               EDGE_W-1:0]               half;
  logic         [             RS_COL_W-1:0]               last_seg;
  logic         [                ROW_W-1:0]               last_tgt;
  logic                                                   check;
  logic         [            ERA_CNT_W-1:0]               targets;
  logic         [                      3:0]               groups;

  // sequencing
  gfinv_state_e                                           state_r;
  gfinv_state_e                                           state_nxt;
  logic                                                   stop;
  logic                                                   err_r;
  logic                                                   abort_r;
  logic                                                   done_r;
  logic                                                   done_nxt;
  logic                                                   ok_r;
  logic                                                   ok_nxt;
  logic                                                   ecc_r;
  logic         [             RS_RES_W-1:0]               residual_r;

  // variable walk
  logic                                                   var_req_valid_r;
  logic         [                IDX_W-1:0]               var_req_r;
  logic         [              VCRED_W-1:0]               var_out_r;
  logic                                                   var_issue;
  logic                                                   var_take;
  logic         [               RS_COL_W:0]               wk_next_r;
  logic         [               RS_COL_W:0]               wk_rsp_r;
  logic         [            ERA_CNT_W-1:0]               era_cnt_r;
  // One bit for every 8-bit index, so that no read passes the end
  logic         [          2**RS_COL_W-1:0]               erased_r;
  logic         [             RS_R_MAX-1:0][RS_COL_W-1:0] pos_r;
  logic                                                   walk_end;

  // table reads
  logic                                                   tab_req_valid_r;
  tab_req_t                                               tab_req_r;
  logic                                                   tab_issue;
  logic                                                   tab_room;
  tab_tag_t                                               tag_in;
  tab_tag_t                                               tag_head;
  logic                                                   tag_valid;
  logic         [$clog2(TAB_CREDITS+1)-1:0]               tag_free;
  logic                                                   tag_empty;
  logic                                                   tag_full;
  logic         [                ROW_W-1:0]               is_row_r;
  logic         [                ROW_W-1:0]               is_tgt_r;
  logic         [             RS_COL_W-1:0]               is_seg_r;
  logic         [               EDGE_W-1:0]               is_base_r;
  logic                                                   is_done_r;
  logic                                                   is_skip;
  logic         [             RS_COL_W-1:0]               is_pos;
  logic         [                 GF_W-1:0]               tab_byte;

  // elimination
  mat_row_t     [             RS_R_MAX-1:0]               mat_r;
  logic         [             RS_R_MAX-1:0]               used_r;
  logic         [             RS_R_MAX-1:0][   ROW_W-1:0] tgt_row_r;
  logic         [                ROW_W-1:0]               col_r;
  logic                                                   found_r;
  logic         [                ROW_W-1:0]               cand_r;
  logic                                                   load_write;
  logic                                                   load_found;
  logic         [                      1:0]               prep_step_r;
  mat_row_t                                               prep_row_r;
  logic         [                 GF_W-1:0]               prep_elem_r;
  logic         [                 GF_W-1:0]               prep_inv_r;
  mat_row_t                                               prep_scaled;
  logic                                                   prep_write;
  logic         [                ROW_W-1:0]               piv_idx_r;
  mat_row_t                                               piv_row_r;
  logic         [                ROW_W-1:0]               sw_row_r;
  logic                                                   sw_issued_r;
  logic                                                   s1_live_r;
  logic                                                   s1_keep_r;
  logic         [                ROW_W-1:0]               s1_idx_r;
  mat_row_t                                               s1_row_r;
  logic         [                 GF_W-1:0]               s1_factor_r;
  mat_row_t                                               swept;
  logic                                                   sweep_write;
  logic                                                   sweep_found;
  logic                                                   sweep_end;

  // residual check numbering
  logic         [                ROW_W-1:0]               rk_row_r;
  logic         [                  ROW_W:0]               rk_tgt_r;
  logic                                                   rank_end;

  // recovery matrix columns
  logic                                                   b1_valid_r;
  logic                                                   b1_first_r;
  logic                                                   b1_last_r;
  logic         [             RS_COL_W-1:0]               b1_seg_r;
  logic         [                 GF_W-1:0]               b1_byte_r;
  tgt_vec_t                                               b1_xcol_r;
  tgt_vec_t                                               xcol;
  logic         [             RS_R_MAX-1:0][    GF_W-1:0] transform_col;
  tgt_vec_t                                               acc_r;
  tgt_vec_t                                               acc_nxt;
  tgt_vec_t                                               out_r;
  logic         [             RS_COL_W-1:0]               out_seg_r;
  logic         [             RS_GRP_W-1:0]               out_grp_r;
  logic         [                      3:0]               out_left_r;
  logic                                                   build_end;

  // location
  logic                                                   loc_busy;
  logic                                                   loc_done;
  logic         [             RS_COL_W-1:0]               loc_scan_seg;
  logic                                                   loc_re;
  gfm_req_t                                               loc_req;

  // recovery matrix RAM
  logic                                                   m_we;
  logic                                                   m_re;
  gfm_req_t                                               m_req;
  logic         [             M_ADDR_W-1:0]               m_waddr;
  logic         [           LANES*GF_W-1:0]               m_wdata;
  logic                                                   m_rvalid;
  logic         [           LANES*GF_W-1:0]               m_rdata;
  logic                                                   m_ce;
  logic                                                   m_ue;

  // ==========================================================================
  // Job shape
  // ==========================================================================

  // Registered at the start of each phase, to keep the job input off the
  // paths of the phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_r      <= '0;
      rows     <= '0;
      last_row <= '0;
      half     <= '0;
      last_seg <= '0;
      check    <= 1'b0;
    end else if (i_start) begin
      n_r      <= i_job.n;
      rows     <= i_job.n - i_job.k;
      last_row <= ROW_W'(i_job.n - i_job.k - 1'b1);
      half     <= EDGE_W'((i_job.n + 1'b1) >> 1);
      last_seg <= RS_COL_W'(i_job.n - 1'b1);
      check    <= i_job.flags.check;
    end
  end

  assign last_tgt  = ROW_W'(era_cnt_r - 1'b1);

  // With CHECK the residual checks follow the erased targets in every column
  assign targets   = check ? ERA_CNT_W'(rows) : era_cnt_r;
  assign groups    = 4'((targets + ERA_CNT_W'(LANES - 1)) >> $clog2(LANES));

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  assign stop      = err_r || abort_r;
  assign walk_end  = (CNT_W'(wk_rsp_r) == n_r);
  assign sweep_end = sw_issued_r && !s1_live_r;
  assign rank_end  = (rk_row_r == last_row);
  assign build_end = is_done_r && tag_empty && !b1_valid_r && (out_left_r == '0);

  always_comb begin
    state_nxt = state_r;
    done_nxt  = 1'b0;
    ok_nxt    = ok_r;
    unique case (state_r)
      GI_IDLE: begin
        if (i_start) begin
          state_nxt = GI_WALK;
          ok_nxt    = 1'b0;
        end else if (i_locate) begin
          state_nxt = GI_LOCATE;
        end
      end

      // the result and the done pulse come from the location pipeline
      GI_LOCATE: begin
        if (loc_done) begin
          state_nxt = GI_IDLE;
        end
      end

      GI_WALK: begin
        if (stop) begin
          state_nxt = GI_DRAIN;
        end else if (walk_end) begin
          if (CNT_W'(era_cnt_r) > rows) begin
            state_nxt = GI_IDLE;
            done_nxt  = 1'b1;
          end else if ((era_cnt_r == '0) && check) begin
            state_nxt = GI_RANK;
          end else if (era_cnt_r == '0) begin
            state_nxt = GI_IDLE;
            done_nxt  = 1'b1;
            ok_nxt    = 1'b1;
          end else begin
            state_nxt = GI_LOAD;
          end
        end
      end

      GI_LOAD: begin
        if (stop) begin
          state_nxt = GI_DRAIN;
        end else if (is_done_r && tag_empty) begin
          state_nxt = GI_PREP;
        end
      end

      // a column without a pivot leaves its target undetermined
      GI_PREP: begin
        if (stop) begin
          state_nxt = GI_DRAIN;
        end else if (!found_r) begin
          state_nxt = GI_IDLE;
          done_nxt  = 1'b1;
        end else if (prep_step_r == 2'd2) begin
          state_nxt = GI_SWEEP;
        end
      end

      GI_SWEEP: begin
        if (stop) begin
          state_nxt = GI_DRAIN;
        end else if (sweep_end && (col_r != last_tgt)) begin
          state_nxt = GI_PREP;
        end else if (sweep_end) begin
          state_nxt = check ? GI_RANK : GI_BUILD;
        end
      end

      GI_RANK: begin
        if (stop) begin
          state_nxt = GI_DRAIN;
        end else if (rank_end) begin
          state_nxt = GI_BUILD;
        end
      end

      GI_BUILD: begin
        if (stop) begin
          state_nxt = GI_DRAIN;
        end else if (build_end) begin
          state_nxt = GI_IDLE;
          done_nxt  = 1'b1;
          ok_nxt    = 1'b1;
        end
      end

      GI_DRAIN: begin
        if ((var_out_r == '0) && tag_empty) begin
          state_nxt = GI_IDLE;
          done_nxt  = 1'b1;
        end
      end

      default: begin
        state_nxt = GI_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= GI_IDLE;
      err_r      <= 1'b0;
      abort_r    <= 1'b0;
      done_r     <= 1'b0;
      ok_r       <= 1'b0;
      ecc_r      <= 1'b0;
      residual_r <= '0;
    end else begin
      state_r <= state_nxt;
      done_r  <= done_nxt;
      ok_r    <= ok_nxt;
      if (i_start) begin
        err_r      <= 1'b0;
        abort_r    <= 1'b0;
        ecc_r      <= 1'b0;
        residual_r <= '0;
      end else begin
        if ((var_take && i_var_rsp_ecc) || (i_tab_rsp_valid && i_tab_rsp.ecc_error)) begin
          err_r <= 1'b1;
        end
        if (i_abort && (state_r != GI_IDLE) && (state_r != GI_LOCATE)) begin
          abort_r <= 1'b1;
        end
        if (done_nxt) begin
          ecc_r <= err_r;
        end
        if (done_nxt && ok_nxt && check) begin
          residual_r <= RS_RES_W'(rows - CNT_W'(era_cnt_r));
        end
      end
    end
  end

  // Handshake outputs are held low in reset
  assign o_done = (done_r || loc_done) && i_rst_n;
  assign o_res.ok = ok_r;
  assign o_res.residual = residual_r;
  assign o_res.ecc_error = ecc_r;

  // ==========================================================================
  // Variable walk
  // ==========================================================================

  // Responses are taken only while reads of this unit are out, because the
  // port is shared with the data phase.
  assign var_take = i_var_rsp_valid && (var_out_r != '0);
  assign var_issue = (state_r == GI_WALK) && !stop && (CNT_W'(wk_next_r) != n_r)
                     && (!var_req_valid_r || i_var_req_ready)
                     && (var_out_r != VCRED_W'(VAR_CREDITS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      var_req_valid_r <= 1'b0;
      var_req_r       <= '0;
      var_out_r       <= '0;
      wk_next_r       <= '0;
      wk_rsp_r        <= '0;
      era_cnt_r       <= '0;
      erased_r        <= '0;
    end else begin
      var_out_r <= var_out_r + VCRED_W'(var_issue) - VCRED_W'(var_take);
      if (var_issue) begin
        var_req_valid_r <= 1'b1;
        var_req_r       <= IDX_W'(wk_next_r);
        wk_next_r       <= wk_next_r + 1'b1;
      end else if (i_var_req_ready) begin
        var_req_valid_r <= 1'b0;
      end
      if (i_start) begin
        wk_next_r <= '0;
        wk_rsp_r  <= '0;
        era_cnt_r <= '0;
        erased_r  <= '0;
      end else if (var_take) begin
        wk_rsp_r <= wk_rsp_r + 1'b1;
        if (i_var_rsp.erased) begin
          erased_r[wk_rsp_r[RS_COL_W-1:0]] <= 1'b1;
          era_cnt_r                        <= era_cnt_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (var_take && i_var_rsp.erased && (era_cnt_r < ERA_CNT_W'(RS_R_MAX))) begin
      pos_r[era_cnt_r[ROW_W-1:0]] <= wk_rsp_r[RS_COL_W-1:0];
    end
  end

  assign o_var_req_valid = var_req_valid_r && i_rst_n;
  assign o_var_req = var_req_r;

  // ==========================================================================
  // Table reads
  // ==========================================================================

  // The load reads row by row, every erased column in target order. The build
  // reads every received segment in index order, rows 0 to n - k - 1 each.
  assign is_pos = pos_r[is_tgt_r];
  assign is_skip = (state_r == GI_BUILD) && erased_r[is_seg_r];
  assign tab_room = (!tab_req_valid_r || i_tab_req_ready) && !tag_full;
  assign tab_issue = ((state_r == GI_LOAD) || (state_r == GI_BUILD)) && !stop && !is_done_r
                     && !is_skip && tab_room;

  always_comb begin
    tag_in       = '0;
    tag_in.row   = is_row_r;
    tag_in.build = (state_r == GI_BUILD);
    if (state_r == GI_BUILD) begin
      tag_in.column = is_seg_r;
      tag_in.high   = is_seg_r[0];
    end else begin
      tag_in.column = RS_COL_W'(is_tgt_r);
      tag_in.high   = is_pos[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tab_req_valid_r <= 1'b0;
      tab_req_r       <= '0;
      is_row_r        <= '0;
      is_tgt_r        <= '0;
      is_seg_r        <= '0;
      is_base_r       <= '0;
      is_done_r       <= 1'b0;
    end else begin
      if (tab_issue) begin
        tab_req_valid_r <= 1'b1;
        tab_req_r.slot  <= i_job.profile;
        if (state_r == GI_BUILD) begin
          tab_req_r.offset <= is_base_r + EDGE_W'(is_seg_r >> 1);
        end else begin
          tab_req_r.offset <= is_base_r + EDGE_W'(is_pos >> 1);
        end
      end else if (i_tab_req_ready) begin
        tab_req_valid_r <= 1'b0;
      end

      if ((state_r == GI_WALK) || (state_r == GI_RANK)
          || ((state_r == GI_SWEEP) && (state_nxt == GI_BUILD))) begin
        is_row_r  <= '0;
        is_tgt_r  <= '0;
        is_seg_r  <= '0;
        is_base_r <= '0;
        is_done_r <= 1'b0;
      end else if (is_skip && !stop && !is_done_r) begin
        if (is_seg_r == last_seg) begin
          is_done_r <= 1'b1;
        end else begin
          is_seg_r <= is_seg_r + 1'b1;
        end
      end else if (tab_issue && (state_r == GI_LOAD)) begin
        if (is_tgt_r == last_tgt) begin
          is_tgt_r <= '0;
          if (is_row_r == last_row) begin
            is_done_r <= 1'b1;
          end else begin
            is_row_r  <= is_row_r + 1'b1;
            is_base_r <= is_base_r + half;
          end
        end else begin
          is_tgt_r <= is_tgt_r + 1'b1;
        end
      end else if (tab_issue) begin
        if (is_row_r == last_row) begin
          is_row_r  <= '0;
          is_base_r <= '0;
          if (is_seg_r == last_seg) begin
            is_done_r <= 1'b1;
          end else begin
            is_seg_r <= is_seg_r + 1'b1;
          end
        end else begin
          is_row_r  <= is_row_r + 1'b1;
          is_base_r <= is_base_r + half;
        end
      end
    end
  end

  assign o_tab_req_valid = tab_req_valid_r && i_rst_n;
  assign o_tab_req       = tab_req_r;

  // One tag a read, pushed at issue, so the FIFO also bounds the reads out
  pen_fifo #(
      .WIDTH($bits(tab_tag_t)),
      .DEPTH(TAB_CREDITS)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (tab_issue),
      .i_data (tag_in),
      .i_pop  (i_tab_rsp_valid),
      .o_valid(tag_valid),
      .o_data (tag_head),
      .o_empty(tag_empty),
      .o_full (tag_full),
      .o_free (tag_free)
  );

  // Free entries are not needed beyond the full flag
  logic unused;
  assign unused = ^tag_free;

  assign tab_byte = tag_head.high ? i_tab_rsp.data[15:8] : i_tab_rsp.data[7:0];

  // ==========================================================================
  // Elimination
  // ==========================================================================

  assign load_write = i_tab_rsp_valid && !tag_head.build && (state_r == GI_LOAD) && !stop;
  assign load_found = load_write && (tag_head.column == '0) && (tab_byte != '0) && !found_r;

  // pivot row scaled by the inverse of its entry
  always_comb begin
    for (int col = 0; col < MAT_COLS; col++) begin
      prep_scaled[col] = gf_mul(prep_row_r[col], prep_inv_r);
    end
  end

  assign prep_write = (state_r == GI_PREP) && found_r && !stop && (prep_step_r == 2'd2);

  // row minus its entry times the pivot row
  always_comb begin
    for (int col = 0; col < MAT_COLS; col++) begin
      swept[col] = s1_row_r[col] ^ gf_mul(piv_row_r[col], s1_factor_r);
    end
  end

  // The first unused row with a non-zero entry in the next column is its
  // pivot, found as the rows are written.
  assign sweep_write = s1_live_r && s1_keep_r && (state_r == GI_SWEEP) && !stop;
  assign sweep_found = sweep_write && !found_r && !used_r[s1_idx_r] && (col_r != last_tgt)
                       && (swept[col_r+1'b1] != '0);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int row = 0; row < RS_R_MAX; row++) begin
        mat_r[row]                        <= '0;
        mat_r[row][MAT_COL_W'(XCOL0+row)] <= 8'h01;
      end
    end else if (load_write) begin
      mat_r[tag_head.row][tag_head.column[ROW_W-1:0]] <= tab_byte;
    end else if (prep_write) begin
      mat_r[cand_r] <= prep_scaled;
    end else if (sweep_write) begin
      mat_r[s1_idx_r] <= swept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r      <= '0;
      col_r       <= '0;
      found_r     <= 1'b0;
      cand_r      <= '0;
      prep_step_r <= '0;
      piv_idx_r   <= '0;
      sw_row_r    <= '0;
      sw_issued_r <= 1'b0;
      s1_live_r   <= 1'b0;
      s1_keep_r   <= 1'b0;
      s1_idx_r    <= '0;
    end else begin
      if (i_start) begin
        used_r  <= '0;
        col_r   <= '0;
        found_r <= 1'b0;
      end else if (load_found || sweep_found) begin
        found_r <= 1'b1;
        cand_r  <= load_found ? tag_head.row : s1_idx_r;
      end else if (prep_write) begin
        found_r        <= 1'b0;
        used_r[cand_r] <= 1'b1;
      end else if ((state_r == GI_SWEEP) && sweep_end && (col_r != last_tgt)) begin
        col_r <= col_r + 1'b1;
      end

      if (state_r != GI_PREP) begin
        prep_step_r <= '0;
      end else if (found_r) begin
        prep_step_r <= prep_step_r + 1'b1;
      end
      if (prep_write) begin
        piv_idx_r   <= cand_r;
        sw_row_r    <= '0;
        sw_issued_r <= 1'b0;
      end

      // sweep issue, one row a cycle
      s1_live_r <= 1'b0;
      if ((state_r == GI_SWEEP) && !sw_issued_r) begin
        s1_live_r <= 1'b1;
        s1_keep_r <= (sw_row_r != piv_idx_r);
        s1_idx_r  <= sw_row_r;
        if (sw_row_r == last_row) begin
          sw_issued_r <= 1'b1;
        end else begin
          sw_row_r <= sw_row_r + 1'b1;
        end
      end
    end
  end

  // Datapath registers without reset
  always_ff @(posedge i_clk) begin
    if (state_r == GI_PREP && prep_step_r == 2'd0) begin
      prep_row_r  <= mat_r[cand_r];
      prep_elem_r <= mat_r[cand_r][col_r];
    end
    if (state_r == GI_PREP && prep_step_r == 2'd1) begin
      prep_inv_r <= GF_INV[prep_elem_r];
    end
    if (prep_write) begin
      piv_row_r        <= prep_scaled;
      tgt_row_r[col_r] <= cand_r;
    end
    if ((state_r == GI_RANK) && !used_r[rk_row_r]) begin
      tgt_row_r[rk_tgt_r[ROW_W-1:0]] <= rk_row_r;
    end
    if ((state_r == GI_SWEEP) && !sw_issued_r) begin
      s1_row_r    <= mat_r[sw_row_r];
      s1_factor_r <= mat_r[sw_row_r][col_r];
    end
  end

  // ==========================================================================
  // Residual check numbering
  // ==========================================================================

  // Unused rows, in increasing order, become targets e and up. The row of
  // each target is written with the datapath registers above.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rk_row_r <= '0;
      rk_tgt_r <= '0;
    end else if (state_r != GI_RANK) begin
      rk_row_r <= '0;
      rk_tgt_r <= (ROW_W + 1)'(era_cnt_r);
    end else begin
      rk_row_r <= rk_row_r + 1'b1;
      if (!used_r[rk_row_r]) begin
        rk_tgt_r <= rk_tgt_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Recovery matrix columns
  // ==========================================================================

  // Column i of the transform, then the rows of the targets in order
  always_comb begin
    for (int row = 0; row < RS_R_MAX; row++) begin
      transform_col[row] = mat_r[row][MAT_COL_W'(XCOL0)+MAT_COL_W'(tag_head.row)];
    end
    for (int tgt = 0; tgt < RS_R_MAX; tgt++) begin
      xcol[tgt] = (ERA_CNT_W'(tgt) < targets) ? transform_col[tgt_row_r[tgt]] : '0;
    end
  end

  always_comb begin
    for (int tgt = 0; tgt < RS_R_MAX; tgt++) begin
      acc_nxt[tgt] = (b1_first_r ? '0 : acc_r[tgt]) ^ gf_mul(b1_xcol_r[tgt], b1_byte_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b1_valid_r <= 1'b0;
      out_left_r <= '0;
      out_grp_r  <= '0;
    end else begin
      b1_valid_r <= i_tab_rsp_valid && tag_head.build && !stop;
      if (stop) begin
        out_left_r <= '0;
      end else if (b1_valid_r && b1_last_r) begin
        out_left_r <= groups;
        out_grp_r  <= '0;
      end else if (out_left_r != '0) begin
        out_left_r <= out_left_r - 1'b1;
        out_grp_r  <= out_grp_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tab_rsp_valid) begin
      b1_first_r <= (tag_head.row == '0);
      b1_last_r  <= (tag_head.row == last_row);
      b1_seg_r   <= tag_head.column;
      b1_byte_r  <= tab_byte;
      b1_xcol_r  <= xcol;
    end
    if (b1_valid_r) begin
      acc_r <= acc_nxt;
    end
    if (b1_valid_r && b1_last_r) begin
      out_r     <= acc_nxt;
      out_seg_r <= b1_seg_r;
    end
  end

  // ==========================================================================
  // Location
  // ==========================================================================

  pen_gfinv_locate u_locate (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_start      (i_locate),
      .i_clear      (i_start),
      .o_busy       (loc_busy),
      .o_done       (loc_done),
      .o_loc        (o_loc),
      .i_n          (n_r),
      .i_erased     (RS_RES_W'(era_cnt_r)),
      .i_rows       (RS_RES_W'(rows)),
      .i_syn        (i_syn),
      .o_scan_seg   (loc_scan_seg),
      .i_scan_erased(erased_r[loc_scan_seg]),
      .o_m_re       (loc_re),
      .o_m_req      (loc_req),
      .i_m_rvalid   (m_rvalid),
      .i_m_rdata    (m_rdata),
      .i_m_ue       (m_ue),
      .o_mark_valid (o_mark_valid),
      .o_mark_seg   (o_mark_seg)
  );

  // ==========================================================================
  // Recovery matrix RAM
  // ==========================================================================

  // The data phase does not read the RAM while a location phase runs
  assign m_re    = loc_busy ? loc_re : (i_m_req_valid && i_rst_n);
  assign m_req   = loc_busy ? loc_req : i_m_req;

  assign m_we    = (out_left_r != '0) && !stop;
  assign m_waddr = {out_seg_r, out_grp_r};
  assign m_wdata = out_r[out_grp_r*LANES+:LANES];

  pen_ecc_tp #(
      .DEPTH(M_WORDS),
      .WIDTH(LANES * GF_W)
  ) u_m_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (m_we),
      .i_waddr (m_waddr),
      .i_wdata (m_wdata),
      .i_re    (m_re),
      .i_raddr ({m_req.column, m_req.group}),
      .o_rvalid(m_rvalid),
      .o_rdata (m_rdata),
      .o_ce    (m_ce),
      .o_ue    (m_ue)
  );

  assign o_m_rsp_valid     = m_rvalid && !loc_busy && i_rst_n;
  assign o_m_rsp.coef      = m_rdata;
  assign o_m_rsp.ecc_error = m_ue;
  assign o_ecc_ce          = ECC_CNT_W'(m_ce);
  assign o_ecc_ue          = ECC_CNT_W'(m_ue);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic var_hold;
  logic tab_hold;

  assign var_hold = o_var_req_valid && !i_var_req_ready;
  assign tab_hold = o_tab_req_valid && !i_tab_req_ready;

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == GI_IDLE);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_locate_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_locate |-> (state_r == GI_IDLE) && !i_start);

  // location follows a CHECK structure phase with at least three residual checks
  a_locate_residual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_locate |-> ok_r && (residual_r >= RS_RES_W'(3)));

  a_locate_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loc_busy |-> state_r == GI_LOCATE);

  a_m_read_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_m_req_valid && loc_busy));

  a_no_write_in_location :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loc_busy |-> !m_we);

  a_done_sources :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(done_r && loc_done));

  // one located segment a phase, at least a cycle ahead of its done
  a_mark_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mark_valid |-> !o_done ##1 o_done);

  logic mark_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_locate || i_start) begin
      mark_seen_r <= 1'b0;
    end else if (o_mark_valid) begin
      mark_seen_r <= 1'b1;
    end
  end

  a_mark_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mark_valid |-> !mark_seen_r);

  a_mark_in_location :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mark_valid |-> state_r == GI_LOCATE);

  a_var_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) var_hold |=> o_var_req_valid && $stable(
      o_var_req
  ));

  a_tab_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tab_hold |=> o_tab_req_valid && $stable(
      o_tab_req
  ));

  a_var_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) var_out_r <= VCRED_W'(VAR_CREDITS));

  a_tab_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tab_rsp_valid |-> tag_valid);

  a_erased_within_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {GI_LOAD, GI_PREP, GI_SWEEP, GI_RANK, GI_BUILD}
    |-> (CNT_W'(era_cnt_r) <= rows) && (rows <= CNT_W'(RS_R_MAX)));

  a_erased_without_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {GI_LOAD, GI_PREP, GI_SWEEP, GI_BUILD} && !check |-> era_cnt_r != '0);

  a_rank_with_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == GI_RANK |-> check);

  // every pivot is used, so the unused rows fill exactly the targets after e
  a_rank_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == GI_RANK) && rank_end && !stop
    |-> CNT_W'(rk_tgt_r) + CNT_W'(!used_r[rk_row_r]) == rows);

  a_rank_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == GI_RANK) && !used_r[rk_row_r] |-> rk_tgt_r < (ROW_W + 1)'(RS_R_MAX));

  a_residual_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (residual_r != '0) |-> ok_r);

  a_load_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tab_rsp_valid && (state_r == GI_LOAD) |-> !tag_head.build);

  a_pivot_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == GI_SWEEP |-> used_r[piv_idx_r]);

  a_candidate_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) found_r |-> !used_r[cand_r]);

  a_column_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b1_valid_r && b1_last_r |-> out_left_r <= 4'd1);

  a_m_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_we |-> (out_grp_r < RS_GRP_W'(M_GROUPS - 1)) || (out_left_r == 4'd1));

endmodule
