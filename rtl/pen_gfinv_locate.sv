// ============================================================================
// pen_gfinv_locate.sv : RS location by proportional residual columns
// ============================================================================

module pen_gfinv_locate
  import pen_pkg::*;
  import pen_gfinv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // phase control
    input  logic     i_abort,
    input  logic     i_start,
    input  logic     i_clear,
    output logic     o_busy,
    output logic     o_done,
    output loc_res_t o_loc,

    // shape of the structure phase
    input logic    [   CNT_W-1:0] i_n,
    input logic    [RS_RES_W-1:0] i_erased,
    input logic    [RS_RES_W-1:0] i_rows,
    input gf_syn_t                i_syn,

    // erased bit of the segment being scanned
    output logic [RS_COL_W-1:0] o_scan_seg,
    input  logic                i_scan_erased,

    // recovery matrix reads
    output logic                           o_m_re,
    output gfm_req_t                       o_m_req,
    input  logic                           i_m_rvalid,
    input  logic     [LANES-1:0][GF_W-1:0] i_m_rdata,
    input  logic                           i_m_ue,

    // located segment
    output logic             o_mark_valid,
    output logic [IDX_W-1:0] o_mark_seg
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // sequencing
  locate_state_e                          state_r;
  locate_state_e                          state_nxt;
  logic                                   done_nxt;
  logic                                   done_r;
  logic                                   err_r;
  logic                                   abort_r;
  logic                                   stop;
  logic                                   empty;
  logic                                   located;
  loc_res_t                               loc_r;

  // syndrome
  logic          [RS_RES_W-1:0]           residual;
  logic          [RS_R_MAX-1:0]           syn_nz;
  logic          [ SYN_Q_W-1:0]           lowest;
  logic                                   syn_zero_r;
  logic          [ SYN_Q_W-1:0]           anchor_r;
  logic          [    GF_W-1:0]           syn_anchor_r;
  logic          [RS_RES_W-1:0]           anchor_target;
  logic          [RS_GRP_W-1:0]           anchor_group_r;
  logic          [         1:0]           anchor_lane_r;
  logic          [RS_GRP_W-1:0]           first_group_r;
  logic          [RS_GRP_W-1:0]           last_group_r;

  // scan
  logic          [RS_COL_W-1:0]           seg_r;
  logic          [RS_GRP_W-1:0]           group_r;
  logic          [RS_GRP_W-1:0]           group_next;
  logic                                   column_last;
  logic                                   scan_last;
  logic                                   issue;
  logic                                   skip;

  // pipeline
  logic                                   rd1_valid_r;
  locate_tag_t                            rd1_tag_r;
  logic                                   rd2_valid_r;
  locate_tag_t                            rd2_tag_r;
  logic                                   wr_valid_r;
  logic          [RS_COL_W-1:0]           wr_seg_r;
  logic                                   wr_first_r;
  logic                                   wr_last_r;
  logic          [   LANES-1:0][GF_W-1:0] wr_word_r;
  logic          [   LANES-1:0][GF_W-1:0] wr_syn_r;
  logic          [   LANES-1:0]           wr_mask_r;
  logic          [    GF_W-1:0]           wr_anchor_r;
  logic          [   LANES-1:0][GF_W-1:0] lane_syn;
  logic          [   LANES-1:0]           lane_mask;
  logic          [   LANES-1:0]           lane_eq;
  logic                                   cmp_valid_r;
  logic          [RS_COL_W-1:0]           cmp_seg_r;
  logic                                   cmp_first_r;
  logic                                   cmp_last_r;
  logic                                   cmp_eq_r;
  logic                                   cmp_nonzero_r;
  logic                                   col_ok_r;
  logic                                   col_match;
  logic          [         1:0]           count_r;
  logic          [RS_COL_W-1:0]           found_r;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  assign stop     = err_r || abort_r;
  assign empty    = !rd1_valid_r && !rd2_valid_r && !wr_valid_r && !cmp_valid_r;
  assign located  = !stop && !syn_zero_r && (count_r == 2'd1);
  assign residual = i_rows - i_erased;

  always_comb begin
    state_nxt = state_r;
    done_nxt  = 1'b0;
    unique case (state_r)
      LC_IDLE: begin
        if (i_start) begin
          state_nxt = LC_SETUP;
        end
      end

      LC_SETUP: begin
        state_nxt = LC_PICK;
      end

      // a zero syndrome matches no column, so nothing is read
      LC_PICK: begin
        state_nxt = (syn_zero_r || stop) ? LC_DRAIN : LC_SCAN;
      end

      LC_SCAN: begin
        if (stop || scan_last) begin
          state_nxt = LC_DRAIN;
        end
      end

      LC_DRAIN: begin
        if (empty && located) begin
          state_nxt = LC_MARK;
        end else if (empty) begin
          state_nxt = LC_IDLE;
          done_nxt  = 1'b1;
        end
      end

      LC_MARK: begin
        state_nxt = LC_IDLE;
        done_nxt  = 1'b1;
      end

      default: begin
        state_nxt = LC_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LC_IDLE;
      done_r  <= 1'b0;
      err_r   <= 1'b0;
      abort_r <= 1'b0;
      loc_r   <= '0;
    end else begin
      state_r <= state_nxt;
      done_r  <= done_nxt;
      if (i_start) begin
        err_r   <= 1'b0;
        abort_r <= 1'b0;
      end else begin
        if (rd2_valid_r && i_m_ue) begin
          err_r <= 1'b1;
        end
        if (i_abort && (state_r != LC_IDLE)) begin
          abort_r <= 1'b1;
        end
      end

      if (i_start || i_clear) begin
        loc_r <= '0;
      end else if (done_nxt) begin
        loc_r.ecc_error <= err_r;
        loc_r.seg       <= IDX_W'(found_r);
        if (state_r == LC_MARK) begin
          loc_r.match <= LOC_ONE;
        end else if (stop || syn_zero_r || (count_r == 2'd0)) begin
          loc_r.match <= LOC_NONE;
        end else begin
          loc_r.match <= LOC_MANY;
        end
      end
    end
  end

  assign o_busy       = (state_r != LC_IDLE);
  assign o_done       = done_r && i_rst_n;
  assign o_loc        = loc_r;
  assign o_mark_valid = (state_r == LC_MARK) && i_rst_n;
  assign o_mark_seg   = IDX_W'(found_r);

  // ==========================================================================
  // Syndrome
  // ==========================================================================

  // a is the lowest q below s with S(q) not zero
  always_comb begin
    for (int q = 0; q < RS_R_MAX; q++) begin
      syn_nz[q] = (i_syn[q] != '0) && (RS_RES_W'(q) < residual);
    end
    lowest = '0;
    for (int q = RS_R_MAX - 1; q >= 0; q--) begin
      if (syn_nz[q]) begin
        lowest = SYN_Q_W'(q);
      end
    end
  end

  assign anchor_target = i_erased + RS_RES_W'(anchor_r);

  always_ff @(posedge i_clk) begin
    if (state_r == LC_SETUP) begin
      syn_zero_r    <= (syn_nz == '0);
      anchor_r      <= lowest;
      first_group_r <= RS_GRP_W'(i_erased >> $clog2(LANES));
      last_group_r  <= RS_GRP_W'((i_rows - 1'b1) >> $clog2(LANES));
    end
    if (state_r == LC_PICK) begin
      syn_anchor_r   <= i_syn[anchor_r];
      anchor_group_r <= RS_GRP_W'(anchor_target >> $clog2(LANES));
      anchor_lane_r  <= anchor_target[1:0];
    end
  end

  // ==========================================================================
  // Scan
  // ==========================================================================

  // Each column starts at the word of h'(a, j) and wraps round its groups
  assign group_next  = (group_r == last_group_r) ? first_group_r : group_r + 1'b1;
  assign column_last = (group_next == anchor_group_r);
  assign scan_last   = (CNT_W'(seg_r) == i_n - 1'b1) && (skip || (issue && column_last));
  assign skip        = (state_r == LC_SCAN) && !stop && i_scan_erased;
  assign issue       = (state_r == LC_SCAN) && !stop && !i_scan_erased;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_r   <= '0;
      group_r <= '0;
    end else if (state_r == LC_PICK) begin
      seg_r   <= '0;
      group_r <= RS_GRP_W'(anchor_target >> $clog2(LANES));
    end else if (skip || (issue && column_last)) begin
      seg_r   <= seg_r + 1'b1;
      group_r <= anchor_group_r;
    end else if (issue) begin
      group_r <= group_next;
    end
  end

  assign o_scan_seg     = seg_r;
  assign o_m_re         = issue && i_rst_n;
  assign o_m_req.column = seg_r;
  assign o_m_req.group  = group_r;

  // ==========================================================================
  // Compare pipeline
  // ==========================================================================

  // Read, then word with its syndrome bytes, then lane compares, then count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd1_valid_r <= 1'b0;
      rd2_valid_r <= 1'b0;
      wr_valid_r  <= 1'b0;
      cmp_valid_r <= 1'b0;
    end else begin
      rd1_valid_r <= issue;
      rd2_valid_r <= rd1_valid_r;
      wr_valid_r  <= rd2_valid_r;
      cmp_valid_r <= wr_valid_r;
    end
  end

  // Syndrome byte q = 4 g + l - e of each lane, and lanes of residual targets
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [ RS_RES_W:0] target;
      logic [SYN_Q_W-1:0] q;
      target = (RS_RES_W + 1)'({rd2_tag_r.group, 2'(lane)});
      q = SYN_Q_W'(target - (RS_RES_W + 1)'(i_erased));
      lane_mask[lane] = (target >= (RS_RES_W + 1)'(i_erased)) && (target < (RS_RES_W + 1)'(i_rows));
      lane_syn[lane] = i_syn[q];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_eq[lane] = !wr_mask_r[lane] ||
          (gf_mul(wr_syn_r[lane], wr_anchor_r) == gf_mul(syn_anchor_r, wr_word_r[lane]));
    end
  end

  assign col_match = cmp_valid_r && cmp_last_r && cmp_nonzero_r && cmp_eq_r
                     && (cmp_first_r || col_ok_r);

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rd1_tag_r <= '{
          seg: seg_r,
          group: group_r,
          first: (group_r == anchor_group_r),
          last: column_last
      };
    end
    rd2_tag_r <= rd1_tag_r;
    if (rd2_valid_r) begin
      wr_seg_r   <= rd2_tag_r.seg;
      wr_first_r <= rd2_tag_r.first;
      wr_last_r  <= rd2_tag_r.last;
      wr_word_r  <= i_m_rdata;
      wr_syn_r   <= lane_syn;
      wr_mask_r  <= lane_mask;
    end
    if (rd2_valid_r && rd2_tag_r.first) begin
      wr_anchor_r <= i_m_rdata[anchor_lane_r];
    end
    if (wr_valid_r) begin
      cmp_seg_r     <= wr_seg_r;
      cmp_first_r   <= wr_first_r;
      cmp_last_r    <= wr_last_r;
      cmp_eq_r      <= &lane_eq;
      cmp_nonzero_r <= (wr_anchor_r != '0);
    end
    if (cmp_valid_r) begin
      col_ok_r <= cmp_eq_r && (cmp_first_r || col_ok_r);
    end
  end

  // Matching columns, saturating at two
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      found_r <= '0;
    end else if (state_r == LC_SETUP) begin
      count_r <= '0;
      found_r <= '0;
    end else if (col_match && (count_r != 2'd2)) begin
      count_r <= count_r + 1'b1;
      if (count_r == 2'd0) begin
        found_r <= cmp_seg_r;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == LC_IDLE);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_residual_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy |-> (i_erased <= i_rows) && (i_rows <= RS_RES_W'(RS_R_MAX)) && (i_rows != '0));

  // the RAM answers every read two cycles after it
  a_read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd2_valid_r |-> i_m_rvalid);

  a_no_stray_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy && i_m_rvalid |-> rd2_valid_r);

  a_read_residual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_re |-> (o_m_req.group >= first_group_r) && (o_m_req.group <= last_group_r));

  a_mark_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mark_valid |=> !o_mark_valid && o_done);

  a_mark_located :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mark_valid |-> (count_r == 2'd1) && !err_r && empty);

  a_done_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_nxt |-> empty);

  a_ecc_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done && o_loc.ecc_error |-> o_loc.match == LOC_NONE);

  a_no_read_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop |-> !o_m_re);

endmodule
