// ============================================================================
// pen_jobq_load_sva.sv : loader's slot busy sample inside the load
// ============================================================================

module pen_jobq_load_sva
  import pen_jobq_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_load_valid,
    input logic        i_load_ready,
    input logic        i_load_done,
    // the loader in its check state, the only state that reads the vector
    input logic        i_load_check,
    input load_state_e i_ld_state
);

  // Load request accepted and not yet done
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_load_valid && i_load_ready) begin
      open_r <= 1'b1;
    end else if (i_load_done) begin
      open_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Neighbour rule of the loader
  // ==========================================================================

  e_load_check_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_load_check || (open_r && !i_load_done && !i_load_ready));

  // ==========================================================================
  // Job queue
  // ==========================================================================

  h_load_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r == (i_ld_state == LD_WAIT));

  // The loader samples o_slot_busy only while pen_jobq waits for the load, so
  // p_load_earlier_coding of pen_jobq_sva holds in every cycle it samples
  p_load_check_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_load_check || (i_ld_state == LD_WAIT));

endmodule
