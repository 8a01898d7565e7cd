// ============================================================================
// pen_xeng_fence_sva.sv : write fence checker bound into pen_xeng_fence
// ============================================================================

// The checker follows one write at a time, chosen by i_track. The proof
// leaves the choice free, and the simulation follows each write in turn.
module pen_xeng_fence_sva
  import pen_pkg::*;
#(
    parameter int unsigned RSP_W = 16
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
    input logic              i_hit,
    input logic              i_full,
    input logic              i_empty,
    input logic              i_alloc,
    input logic [WBEATS_W:0] i_alloc_cmds,
    input logic              i_wr_rsp,
    input logic              i_track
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
    if (!i_rst_n || i_flush) begin
      pending_r <= '0;
      tracked_r <= 1'b0;
    end else begin
      pending_r <= pending_nxt;
      if (tracked_live && i_wr_rsp) begin
        tracked_left_r <= tracked_left_r - 1'b1;
      end
      // The tracked write is released by its own last response
      if (tracked_r && !tracked_live) begin
        tracked_r <= 1'b0;
      end
      if (i_alloc && i_track && !tracked_live) begin
        tracked_r       <= 1'b1;
        tracked_start_r <= i_wr_start;
        tracked_end_r   <= i_wr_end;
        tracked_left_r  <= pending_nxt;
      end
    end
  end

  // ==========================================================================
  // Neighbour rules: the engine's protocol around the fence
  // ==========================================================================

  e_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_alloc || (!i_full && !i_hit && i_wr_check && i_alloc_cmds != '0));

  e_response_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wr_rsp || (pending_r != '0));

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A read or write overlapping an outstanding write is held
  p_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tracked_live && i_rd_check && i_rd_start < tracked_end_r && tracked_start_r < i_rd_end)
      || i_hit);

  p_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tracked_live && i_wr_check && i_wr_start < tracked_end_r && tracked_start_r < i_wr_end)
      || i_hit);

  // Entries drain with the responses
  p_empty_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_empty == (pending_r == '0));

endmodule
