// ============================================================================
// pen_xeng_fence.sv : address fence over accepted write targets
// ============================================================================

module pen_xeng_fence
  import pen_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // ranges of the operation waiting for acceptance, end exclusive
    input  logic            i_rd_check,
    input  logic [ADDR_W:0] i_rd_start,
    input  logic [ADDR_W:0] i_rd_end,
    input  logic            i_wr_check,
    input  logic [ADDR_W:0] i_wr_start,
    input  logic [ADDR_W:0] i_wr_end,
    output logic            o_hit,
    output logic            o_full,

    // allocation at acceptance, release by write responses in command order
    input  logic              i_alloc,
    input  logic [WBEATS_W:0] i_alloc_cmds,
    input  logic              i_wr_rsp,
    output logic              o_empty
);

  localparam int unsigned ENTRY_W = $clog2(DEPTH);

  // ==========================================================================
  // Entries
  // ==========================================================================

  logic [  DEPTH-1:0]             valid_r;
  logic [  DEPTH-1:0][  ADDR_W:0] start_r;
  logic [  DEPTH-1:0][  ADDR_W:0] end_r;
  logic [  DEPTH-1:0][WBEATS_W:0] cmds_r;
  logic [ENTRY_W-1:0]             head_r;
  logic [ENTRY_W-1:0]             tail_r;
  logic [  ENTRY_W:0]             count_r;
  logic                           release_head;

  assign release_head = i_wr_rsp && count_r != 0 && cmds_r[head_r] == 1;
  assign o_full       = count_r == (ENTRY_W + 1)'(DEPTH);
  assign o_empty      = count_r == 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_alloc) begin
        valid_r[tail_r] <= 1'b1;
        tail_r          <= tail_r + 1'b1;
      end
      if (release_head) begin
        valid_r[head_r] <= 1'b0;
        head_r          <= head_r + 1'b1;
      end
      count_r <= count_r + (ENTRY_W + 1)'(i_alloc) - (ENTRY_W + 1)'(release_head);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      start_r[tail_r] <= i_wr_start;
      end_r[tail_r]   <= i_wr_end;
      cmds_r[tail_r]  <= i_alloc_cmds;
    end
    if (i_wr_rsp && count_r != 0 && cmds_r[head_r] != 1) begin
      cmds_r[head_r] <= cmds_r[head_r] - 1'b1;
    end
  end

  // ==========================================================================
  // Overlap compare
  // ==========================================================================

  always_comb begin
    o_hit = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (valid_r[entry]) begin
        if (i_rd_check && i_rd_start < end_r[entry] && start_r[entry] < i_rd_end) begin
          o_hit = 1'b1;
        end
        if (i_wr_check && i_wr_start < end_r[entry] && start_r[entry] < i_wr_end) begin
          o_hit = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_no_overlapping_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !o_hit);

  a_alloc_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !o_full || i_flush);

  a_alloc_has_cmds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> i_alloc_cmds != 0);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (ENTRY_W + 1)'(DEPTH));

  a_empty_no_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty == (valid_r == '0));

  a_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_empty || (valid_r[head_r] && cmds_r[head_r] != '0));

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry_checks
    a_rd_hit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(valid_r[entry] && i_rd_check && i_rd_start < end_r[entry] && start_r[entry] < i_rd_end)
      || o_hit);

    a_wr_hit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(valid_r[entry] && i_wr_check && i_wr_start < end_r[entry] && start_r[entry] < i_wr_end)
      || o_hit);
  end

endmodule
