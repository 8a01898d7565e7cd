// ============================================================================
// pen_fifo_sva.sv : FIFO checker bound into pen_fifo
// ============================================================================

module pen_fifo_sva #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_flush,
    input logic                          i_push,
    input logic [             WIDTH-1:0] i_data,
    input logic                          i_pop,
    input logic                          i_valid,
    input logic [             WIDTH-1:0] i_head,
    input logic                          i_empty,
    input logic                          i_full,
    input logic [             CNT_W-1:0] i_free,
    input logic [DEPTH-1:0][WIDTH-1:0] i_mem,
    input logic [             PTR_W-1:0] i_rd_ptr,
    input logic [             PTR_W-1:0] i_wr_ptr,
    input logic [             CNT_W-1:0] i_count
);

  // ==========================================================================
  // Reference queue, head at entry 0
  // ==========================================================================

  logic [DEPTH-1:0][WIDTH-1:0] queue_r;
  logic [DEPTH-1:0][WIDTH-1:0] queue_nxt;
  logic [CNT_W-1:0]            count_r;
  logic [CNT_W-1:0]            count_nxt;
  logic [CNT_W-1:0]            tail;

  assign tail = count_r - CNT_W'(i_pop);

  always_comb begin
    queue_nxt = queue_r;
    count_nxt = count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    if (i_pop) begin
      for (int entry = 0; entry < DEPTH - 1; entry++) begin
        queue_nxt[entry] = queue_r[entry+1];
      end
    end
    if (i_push) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (CNT_W'(entry) == tail) begin
          queue_nxt[entry] = i_data;
        end
      end
    end
    if (i_flush) begin
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  // ==========================================================================
  // Neighbour rules
  // ==========================================================================

  e_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush || !i_push || i_pop || (count_r < CNT_W'(DEPTH)));

  e_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush || !i_pop || (count_r != '0));

  // ==========================================================================
  // Outputs against the reference
  // ==========================================================================

  p_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid == (count_r != '0));

  p_empty_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_empty == (count_r == '0));

  p_full_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_full == (count_r == CNT_W'(DEPTH)));

  p_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free == CNT_W'(DEPTH) - count_r);

  // Every entry leaves once, in order, with its data
  p_head_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r == '0) || (i_head == queue_r[0]));

  // ==========================================================================
  // Pointer and storage invariants
  // ==========================================================================

  logic [PTR_W:0] wr_expect;

  assign wr_expect = {1'b0, i_rd_ptr} + (PTR_W + 1)'(count_r) -
      (((PTR_W + 1)'(i_rd_ptr) + (PTR_W + 1)'(count_r) >= (PTR_W + 1)'(DEPTH)) ?
       (PTR_W + 1)'(DEPTH) : '0);

  h_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_count == count_r) && (count_r <= CNT_W'(DEPTH)));

  h_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(i_rd_ptr) < DEPTH) && ((PTR_W + 1)'(i_wr_ptr) == wr_expect));

  // The carry bit of a slot is zero after the wrap
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PTR_W:0] slot;
    /* verilator lint_on UNUSEDSIGNAL */

    assign slot = (PTR_W + 1)'(i_rd_ptr) + (PTR_W + 1)'(entry) -
        (((PTR_W + 1)'(i_rd_ptr) + (PTR_W + 1)'(entry) >= (PTR_W + 1)'(DEPTH)) ?
         (PTR_W + 1)'(DEPTH) : '0);

    h_storage :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (CNT_W'(entry) >= count_r) || (i_mem[slot[PTR_W-1:0]] == queue_r[entry]));
  end

endmodule
