// ============================================================================
// pen_xeng_fifo.sv : small flop FIFO of the symbol engine
// ============================================================================

module pen_xeng_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic             o_full
);

  // Pointers wrap naturally, so DEPTH must be a power of two
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [PTR_W-1:0]            head_r;
  logic [PTR_W-1:0]            tail_r;
  logic [  PTR_W:0]            count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        tail_r <= tail_r + 1'b1;
      end
      if (i_pop) begin
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + (PTR_W + 1)'(i_push) - (PTR_W + 1)'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[tail_r] <= i_data;
    end
  end

  assign o_data  = entry_r[head_r];
  assign o_empty = count_r == 0;
  assign o_full  = count_r == (PTR_W + 1)'(DEPTH);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push |-> !o_full || i_pop);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pop |-> !o_empty);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (PTR_W + 1)'(DEPTH));

  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r - head_r == PTR_W'(count_r));

  a_full_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_full && o_empty));

endmodule
