// ============================================================================
// pen_peel_resid.sv : residual checks of a CHECK structure phase
// ============================================================================

module pen_peel_resid
  import pen_pkg::*;
  import pen_peel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_stop,

    // pivot sources from the result queries of the elimination
    input  logic                      i_check,
    input  logic                      i_snoop,
    input  logic                      i_dq_valid,
    input  logic        [  COL_W-1:0] i_dq_index,
    input  logic                      i_dq_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the source check is needed here.
    input  dense_info_t               i_dq_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [INACT_W-1:0] i_rank,
    output logic                      o_mark_valid,
    output logic        [  IDX_W-1:0] o_mark_index,

    // sequencing
    input  logic             i_go,
    input  logic             i_rebuild,
    input  logic [CNT_W-1:0] i_n,
    input  logic [CNT_W-1:0] i_m,
    input  logic [  REC_W:0] i_rec_len,
    output logic             o_done,
    output logic             o_idle,
    output logic             o_err,
    output logic [CNT_W-1:0] o_residual,

    // variable walk of the kept result
    output logic                o_var_rd_valid,
    output logic    [IDX_W-1:0] o_var_rd_index,
    // verilator lint_off UNUSEDSIGNAL
    // The walk needs only the four flags.
    input  vstate_t             i_var_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                i_var_rsp_ecc,
    output logic                o_lk_valid,
    output logic    [IDX_W-1:0] o_lk_var,
    input  logic                i_lk_ok,
    input  logic                i_build_busy,

    // check state reads
    output logic                   o_chk_valid,
    output logic       [IDX_W-1:0] o_chk_index,
    input  logic                   i_chk_ready,
    input  logic                   i_chk_rsp_valid,
    input  logic       [IDX_W-1:0] i_chk_rsp_index,
    // verilator lint_off UNUSEDSIGNAL
    // The list needs only the count.
    input  chk_state_t             i_chk_rsp,
    // verilator lint_on UNUSEDSIGNAL

    // residual list writes
    output logic             o_list_valid,
    output logic [REC_W-1:0] o_list_addr,
    output rec_t             o_list
);

  localparam int unsigned VAR_DEPTH = 4;
  localparam int unsigned VAR_CNT_W = $clog2(VAR_DEPTH + 1);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // sequencing
  resid_step_e                 step_r;
  resid_step_e                 step_nxt;
  logic        [    CNT_W-1:0] walk_r;
  logic        [    CNT_W-1:0] walk_nxt;
  logic        [    CNT_W-1:0] walk_end;
  logic                        walk_done;
  logic                        issue;
  logic                        done_r;
  logic                        done_nxt;

  // pivot source marks
  logic                        dq_s1_r;
  logic        [    COL_W-1:0] dq_index_r;
  logic                        mark_valid_r;
  logic        [    IDX_W-1:0] mark_index_r;

  // variable walk
  logic                        var_s1_r;
  logic                        var_s2_r;
  logic        [    IDX_W-1:0] var_s1_index_r;
  logic        [    IDX_W-1:0] var_s2_index_r;
  logic                        var_keep;
  logic                        var_valid;
  logic        [    IDX_W-1:0] var_head;
  logic        [VAR_CNT_W-1:0] var_free;
  logic                        var_pop;

  // check reads and list writes
  logic                        chk_s1_r;
  logic                        chk_s2_r;
  logic                        list_valid_r;
  logic        [    REC_W-1:0] list_addr_r;
  logic        [    IDX_W-1:0] list_check_r;
  logic        [    CNT_W-1:0] residual_r;

  // ==========================================================================
  // Pivot sources
  // ==========================================================================

  // The result query of column i during the last elimination step also
  // answers with the check of pivot source i. Sources below the rank keep
  // their check out of the residual list.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dq_s1_r      <= 1'b0;
      mark_valid_r <= 1'b0;
    end else begin
      dq_s1_r      <= i_snoop && i_check && i_dq_valid && !i_stop;
      mark_valid_r <= dq_s1_r && i_dq_rsp_valid && !i_stop && (INACT_W'(dq_index_r) < i_rank);
    end
  end

  always_ff @(posedge i_clk) begin
    dq_index_r   <= i_dq_index;
    mark_index_r <= i_dq_rsp.src_check;
  end

  assign o_mark_valid = mark_valid_r;
  assign o_mark_index = mark_index_r;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  assign walk_end = (step_r == RS_WALK) ? i_n : i_m;
  assign walk_done = (walk_r == walk_end);

  always_comb begin
    step_nxt = step_r;
    walk_nxt = walk_r;
    done_nxt = 1'b0;
    if (i_go) begin
      step_nxt = i_rebuild ? RS_WALK : RS_LIST;
      walk_nxt = '0;
    end else if (i_stop) begin
      step_nxt = RS_IDLE;
    end else begin
      if (issue) begin
        walk_nxt = walk_r + 1'b1;
      end
      unique case (step_r)
        RS_WALK: begin
          if (walk_done && !var_s1_r && !var_s2_r && !var_valid) begin
            step_nxt = RS_SETTLE;
          end
        end
        RS_SETTLE: begin
          if (!i_build_busy) begin
            step_nxt = RS_LIST;
            walk_nxt = '0;
          end
        end
        RS_LIST: begin
          if (walk_done && !chk_s1_r && !chk_s2_r && !list_valid_r) begin
            step_nxt = RS_IDLE;
            done_nxt = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= RS_IDLE;
      walk_r <= '0;
      done_r <= 1'b0;
    end else begin
      step_r <= step_nxt;
      walk_r <= walk_nxt;
      done_r <= done_nxt;
    end
  end

  // ==========================================================================
  // Kept result: column lists added again
  // ==========================================================================

  // Peeling subtracted every resolved and inactive variable from its checks.
  // Adding back each variable that the kept result does not resolve leaves a
  // count of zero exactly on the checks that it lets through.
  assign issue = !i_stop && !walk_done
                 && (((step_r == RS_WALK)
                      && (var_free > VAR_CNT_W'(var_s1_r) + VAR_CNT_W'(var_s2_r)))
                     || ((step_r == RS_LIST) && i_chk_ready));

  assign o_var_rd_valid = issue && (step_r == RS_WALK) && i_rst_n;
  assign o_var_rd_index = IDX_W'(walk_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      var_s1_r <= 1'b0;
      var_s2_r <= 1'b0;
    end else begin
      var_s1_r <= o_var_rd_valid;
      var_s2_r <= var_s1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    var_s1_index_r <= IDX_W'(walk_r);
    var_s2_index_r <= var_s1_index_r;
  end

  assign var_keep = var_s2_r && !i_var_rsp_ecc && !i_stop && i_var_rsp.erased
                    && (i_var_rsp.inactive || !i_var_rsp.resolved || !i_var_rsp.zero_vec);

  pen_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(VAR_DEPTH)
  ) u_var_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_go || i_stop),
      .i_push (var_keep),
      .i_data (var_s2_index_r),
      .i_pop  (var_pop),
      .o_valid(var_valid),
      .o_data (var_head),
      .o_empty(),
      .o_full (),
      .o_free (var_free)
  );

  assign var_pop = var_valid && i_lk_ok && !i_stop;
  assign o_lk_valid = var_pop;
  assign o_lk_var = var_head;

  // ==========================================================================
  // Residual list
  // ==========================================================================

  assign o_chk_valid = issue && (step_r == RS_LIST) && i_rst_n;
  assign o_chk_index = IDX_W'(walk_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_s1_r     <= 1'b0;
      chk_s2_r     <= 1'b0;
      list_valid_r <= 1'b0;
      residual_r   <= '0;
    end else begin
      chk_s1_r     <= o_chk_valid;
      chk_s2_r     <= chk_s1_r;
      list_valid_r <= chk_s2_r && i_chk_rsp_valid && !i_stop && (i_chk_rsp.count == '0);
      if (i_flush) begin
        residual_r <= '0;
      end else if (chk_s2_r && i_chk_rsp_valid && !i_stop && (i_chk_rsp.count == '0)) begin
        residual_r <= residual_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    list_addr_r  <= REC_W'(i_rec_len) + REC_W'(residual_r);
    list_check_r <= i_chk_rsp_index;
  end

  assign o_list_valid = list_valid_r;
  assign o_list_addr = list_addr_r;
  assign o_list = '{var_index: '0, chk_index: list_check_r};

  // ==========================================================================
  // Status
  // ==========================================================================

  assign o_done = done_r;
  assign o_residual = residual_r;
  assign o_err = var_s2_r && i_var_rsp_ecc;
  assign o_idle = (step_r == RS_IDLE) && !var_s1_r && !var_s2_r && !chk_s1_r && !chk_s2_r
                  && !list_valid_r && !dq_s1_r && !mark_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_go_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> o_idle);

  a_var_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) var_keep |-> var_free != '0);

  // After a stop the answer may arrive in the drain state, where it is unused
  a_chk_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_s2_r && !i_stop |-> i_chk_rsp_valid);

  a_mark_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dq_s1_r |-> i_dq_rsp_valid);

  // The record and the list together never pass the checks
  a_list_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_list_valid |-> CNT_W'(i_rec_len) + residual_r <= i_m);

endmodule
