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
  logic             valid;
  logic [WIDTH-1:0] head;
  logic             empty;
  logic             full;
  logic [CNT_W-1:0] free;
  logic [CNT_W-1:0] count;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // ==========================================================================
  // Unit, with the checker of pen_fifo_bind.sv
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

  // ==========================================================================
  // Environment: the checker's neighbour rules
  // ==========================================================================

  assign count = u_dut.u_fifo_sva.count_r;

  always_comb begin
    if (i_rst_n && !i_flush) begin
      assume (!i_pop || count != '0);
      assume (!i_push || i_pop || count < CNT_W'(DEPTH));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_full_after_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full && i_pop && i_push);

  c_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop && 32'(u_dut.rd_ptr_r) == DEPTH - 1);

endmodule
