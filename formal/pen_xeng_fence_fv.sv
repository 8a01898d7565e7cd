// ============================================================================
// pen_xeng_fence_fv.sv : proof harness of the write address fence
// ============================================================================

module pen_xeng_fence_fv
  import pen_pkg::*;
#(
    parameter  int unsigned DEPTH    = 4,
    parameter  int unsigned CMDS_MAX = 3,
    parameter  int unsigned SPAN_W   = 5,
    localparam int unsigned RSP_W    = 8
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush,
    input logic              i_rd_check,
    input logic [  ADDR_W:0] i_rd_start,
    input logic [  ADDR_W:0] i_rd_end,
    input logic              i_wr_check,
    input logic [  ADDR_W:0] i_wr_start,
    input logic [  ADDR_W:0] i_wr_end,
    input logic              i_alloc,
    input logic [WBEATS_W:0] i_alloc_cmds,
    input logic              i_wr_rsp,
    input logic              i_track
);

  // The initial value marks the first cycle of the proof, which starts in reset

  /* verilator lint_off PROCASSINIT */
  logic first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic hit;
  logic full;
  logic empty;

  pen_xeng_fence #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_rd_check  (i_rd_check),
      .i_rd_start  (i_rd_start),
      .i_rd_end    (i_rd_end),
      .i_wr_check  (i_wr_check),
      .i_wr_start  (i_wr_start),
      .i_wr_end    (i_wr_end),
      .o_hit       (hit),
      .o_full      (full),
      .o_empty     (empty),
      .i_alloc     (i_alloc),
      .i_alloc_cmds(i_alloc_cmds),
      .i_wr_rsp    (i_wr_rsp)
  );

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ==========================================================================
  // Checker, the one bound into the unit in simulation
  // ==========================================================================

  pen_xeng_fence_sva #(
      .RSP_W(RSP_W)
  ) u_sva (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_rd_check  (i_rd_check),
      .i_rd_start  (i_rd_start),
      .i_rd_end    (i_rd_end),
      .i_wr_check  (i_wr_check),
      .i_wr_start  (i_wr_start),
      .i_wr_end    (i_wr_end),
      .i_hit       (hit),
      .i_full      (full),
      .i_empty     (empty),
      .i_alloc     (i_alloc),
      .i_alloc_cmds(i_alloc_cmds),
      .i_wr_rsp    (i_wr_rsp),
      .i_track     (i_track)
  );

  // ==========================================================================
  // Environment: the checker's neighbour rules and a small address window
  // ==========================================================================

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    // Ranges are drawn from a small window to keep the comparators small
    assume (i_rd_start[ADDR_W:SPAN_W] == '0 && i_rd_end[ADDR_W:SPAN_W] == '0);
    assume (i_wr_start[ADDR_W:SPAN_W] == '0 && i_wr_end[ADDR_W:SPAN_W] == '0);
    if (i_rst_n) begin
      if (i_alloc) begin
        assume (!full && !hit && i_wr_check);
        assume (i_alloc_cmds != '0 && i_alloc_cmds <= (WBEATS_W + 1)'(CMDS_MAX));
      end
      if (i_wr_rsp) begin
        assume (u_sva.pending_r != '0);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_held_then_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_sva.tracked_r && !u_sva.tracked_live && i_rd_check && i_rd_start < u_sva.tracked_end_r
      && u_sva.tracked_start_r < i_rd_end && !hit && !full && u_sva.pending_r != '0);

endmodule
