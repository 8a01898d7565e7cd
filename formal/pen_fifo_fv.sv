// ============================================================================
// pen_fifo_fv.sv : proof harness of the shared FIFO
// ============================================================================

module pen_fifo_fv #(
    parameter  int unsigned WIDTH = 2,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_flush,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop
);

  // The initial value marks the first cycle of the proof, which starts in reset

  /* verilator lint_off PROCASSINIT */
  logic             first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic [WIDTH-1:0] symbol_a_r;
  logic [WIDTH-1:0] symbol_b_r;
  logic             valid;
  logic [WIDTH-1:0] head;
  logic             empty;
  logic             full;
  logic [CNT_W-1:0] free;
  logic [CNT_W-1:0] count;
  logic             b_popped;

  // ==========================================================================
  // Free symbols and initial reset
  // ==========================================================================

  // No reset and no next value, so each register holds one arbitrary value
  always_ff @(posedge i_clk) begin
    first_r    <= 1'b0;
    symbol_a_r <= symbol_a_r;
    symbol_b_r <= symbol_b_r;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // ==========================================================================
  // Unit and tracker
  // ==========================================================================

  pen_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_push),
      .i_data (i_data),
      .i_pop  (i_pop),
      .o_valid(valid),
      .o_data (head),
      .o_empty(empty),
      .o_full (full),
      .o_free (free)
  );

  pen_fifo_track_fv #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_track (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push      (i_push),
      .i_push_data (i_data),
      .i_pop       (i_pop),
      .i_head_valid(valid),
      .i_head_data (head),
      .i_symbol_a  (symbol_a_r),
      .i_symbol_b  (symbol_b_r),
      .o_count     (count),
      .o_b_popped  (b_popped)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // pop only when valid, push only when not full or popping
  always_comb begin
    if (i_rst_n && !i_flush) begin
      assume (!i_pop || valid);
      assume (!i_push || i_pop || count < CNT_W'(DEPTH));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  p_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == (count != '0));

  p_empty_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty == (count == '0));

  p_full_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full == (count == CNT_W'(DEPTH)));

  p_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free == CNT_W'(DEPTH) - count);

  c_b_popped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_popped && count == CNT_W'(DEPTH));

endmodule
