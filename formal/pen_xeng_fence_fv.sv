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

  // ==========================================================================
  // Reference: outstanding responses and one tracked write
  // ==========================================================================

  logic [RSP_W-1:0] pending_r;
  logic [RSP_W-1:0] pending_nxt;
  logic             tracked_r;
  logic [ ADDR_W:0] tracked_start_r;
  logic [ ADDR_W:0] tracked_end_r;
  logic [RSP_W-1:0] tracked_left_r;
  logic             tracked_live;

  assign pending_nxt  = pending_r + (i_alloc ? RSP_W'(i_alloc_cmds) : '0) - RSP_W'(i_wr_rsp);
  assign tracked_live = tracked_r && tracked_left_r != '0;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pending_r <= '0;
      tracked_r <= 1'b0;
    end else begin
      pending_r <= pending_nxt;
      if (tracked_live && i_wr_rsp) begin
        tracked_left_r <= tracked_left_r - 1'b1;
      end
      // The tracked write is released by its own last response
      if (i_alloc && i_track && !tracked_r) begin
        tracked_r       <= 1'b1;
        tracked_start_r <= i_wr_start;
        tracked_end_r   <= i_wr_end;
        tracked_left_r  <= pending_r + RSP_W'(i_alloc_cmds) - RSP_W'(i_wr_rsp);
      end
    end
  end

  // ==========================================================================
  // Environment: the engine's protocol around the fence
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
        assume (pending_r != '0);
      end
      if (i_flush) begin
        assume (pending_r == '0);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A read or write overlapping an outstanding write is held
  p_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tracked_live && i_rd_check && i_rd_start < tracked_end_r && tracked_start_r < i_rd_end)
      || hit);

  p_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tracked_live && i_wr_check && i_wr_start < tracked_end_r && tracked_start_r < i_wr_end)
      || hit);

  // Entries drain with the responses
  p_empty_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty == (pending_r == '0));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_held_then_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tracked_r && !tracked_live && i_rd_check && i_rd_start < tracked_end_r
      && tracked_start_r < i_rd_end && !hit && full == 1'b0 && pending_r != '0);

endmodule
