// ============================================================================
// pen_sched_fifo.sv : small flop FIFO of the scheduler
// ============================================================================

module pen_sched_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic             o_full
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0]   mem_r   [DEPTH];
  logic [PTR_W-1:0]   wr_ptr_r;
  logic [PTR_W-1:0]   wr_ptr_nxt;
  logic [PTR_W-1:0]   rd_ptr_r;
  logic [PTR_W-1:0]   rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  // ==========================================================================
  // Pointers
  // ==========================================================================

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (i_push) begin
      wr_ptr_nxt = wr_ptr_r + PTR_W'(1);
    end
    if (i_pop) begin
      rd_ptr_nxt = rd_ptr_r + PTR_W'(1);
    end
    if (i_push && !i_pop) begin
      count_nxt = count_r + COUNT_W'(1);
    end else if (!i_push && i_pop) begin
      count_nxt = count_r - COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_data  = mem_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == COUNT_W'(DEPTH));

  // ==========================================================================
  // Assertions
  // ==========================================================================

  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $error("DEPTH must be a power of two");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_r - rd_ptr_r == PTR_W'(count_r));

  a_full_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_full && o_empty));

endmodule
