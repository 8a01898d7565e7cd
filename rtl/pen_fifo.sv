// ============================================================================
// pen_fifo.sv : small flop FIFO shared by the units
// ============================================================================

module pen_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_data,
    input  logic                       i_pop,
    output logic                       o_valid,
    output logic [          WIDTH-1:0] o_data,
    output logic                       o_empty,
    output logic                       o_full,
    output logic [$clog2(DEPTH+1)-1:0] o_free
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0]            rd_ptr_r;
  logic [PTR_W-1:0]            rd_ptr_nxt;
  logic [PTR_W-1:0]            wr_ptr_r;
  logic [PTR_W-1:0]            wr_ptr_nxt;
  logic [CNT_W-1:0]            count_r;
  logic [CNT_W-1:0]            count_nxt;
  logic [WIDTH-1:0]            read_data;

  // ==========================================================================
  // Pointers
  // ==========================================================================

  // DEPTH need not be a power of two
  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    rd_ptr_nxt = rd_ptr_r;
    wr_ptr_nxt = wr_ptr_r;
    count_nxt  = count_r;
    if (i_flush) begin
      rd_ptr_nxt = '0;
      wr_ptr_nxt = '0;
      count_nxt  = '0;
    end else begin
      if (i_push) begin
        wr_ptr_nxt = ptr_inc(wr_ptr_r);
      end
      if (i_pop) begin
        rd_ptr_nxt = ptr_inc(rd_ptr_r);
      end
      count_nxt = count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Entries are selected by compare, not by index, so a pointer past DEPTH-1
  // writes nothing and reads zero when DEPTH is not a power of two.
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (i_push && !i_flush && (wr_ptr_r == PTR_W'(entry))) begin
        mem_r[entry] <= i_data;
      end
    end
  end

  always_comb begin
    read_data = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      read_data = read_data | ({WIDTH{rd_ptr_r == PTR_W'(entry)}} & mem_r[entry]);
    end
  end

  assign o_valid = (count_r != '0);
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == CNT_W'(DEPTH));
  assign o_data  = read_data;
  assign o_free  = CNT_W'(DEPTH) - count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push |-> !o_full || i_pop);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pop |-> o_valid);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));

  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == CNT_W'(DEPTH)) ? (wr_ptr_r == rd_ptr_r)
    : (wr_ptr_r >= rd_ptr_r) ? (CNT_W'(wr_ptr_r - rd_ptr_r) == count_r)
    : (CNT_W'(DEPTH) - CNT_W'(rd_ptr_r - wr_ptr_r) == count_r));

  a_full_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_full && o_empty));

endmodule
