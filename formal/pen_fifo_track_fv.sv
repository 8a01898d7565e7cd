// ============================================================================
// pen_fifo_track_fv.sv : two-symbol order tracker for FIFO proofs
// ============================================================================

module pen_fifo_track_fv #(
    parameter  int unsigned WIDTH = 2,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_push_data,
    input  logic             i_pop,
    input  logic             i_head_valid,
    input  logic [WIDTH-1:0] i_head_data,
    input  logic [WIDTH-1:0] i_symbol_a,
    input  logic [WIDTH-1:0] i_symbol_b,
    output logic [CNT_W-1:0] o_count,
    output logic             o_b_popped
);

  // Symbol states
  localparam logic [1:0] SYM_NONE = 2'd0;
  localparam logic [1:0] SYM_IN = 2'd1;
  localparam logic [1:0] SYM_OUT = 2'd2;

  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;
  logic [      1:0] a_state_r;
  logic [      1:0] a_state_nxt;
  logic [CNT_W-1:0] a_ahead_r;
  logic [CNT_W-1:0] a_ahead_nxt;
  logic [      1:0] b_state_r;
  logic [      1:0] b_state_nxt;
  logic [CNT_W-1:0] b_ahead_r;
  logic [CNT_W-1:0] b_ahead_nxt;
  logic             push_a;
  logic             push_b;
  logic             pop_a;
  logic             pop_b;

  assign push_a = i_push && (i_push_data == i_symbol_a);
  assign push_b = i_push && (i_push_data == i_symbol_b);
  assign pop_a  = i_pop && (i_head_data == i_symbol_a);
  assign pop_b  = i_pop && (i_head_data == i_symbol_b);

  // ==========================================================================
  // Reference count and symbol positions
  // ==========================================================================

  always_comb begin
    count_nxt   = count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    a_state_nxt = a_state_r;
    a_ahead_nxt = a_ahead_r;
    b_state_nxt = b_state_r;
    b_ahead_nxt = b_ahead_r;

    if (a_state_r == SYM_IN && i_pop) begin
      if (a_ahead_r == '0) begin
        a_state_nxt = SYM_OUT;
      end else begin
        a_ahead_nxt = a_ahead_r - 1'b1;
      end
    end
    if (push_a) begin
      a_state_nxt = SYM_IN;
      a_ahead_nxt = count_r - CNT_W'(i_pop);
    end

    if (b_state_r == SYM_IN && i_pop) begin
      if (b_ahead_r == '0) begin
        b_state_nxt = SYM_OUT;
      end else begin
        b_ahead_nxt = b_ahead_r - 1'b1;
      end
    end
    if (push_b) begin
      b_state_nxt = SYM_IN;
      b_ahead_nxt = count_r - CNT_W'(i_pop);
    end

    if (i_flush) begin
      count_nxt   = '0;
      a_state_nxt = SYM_NONE;
      b_state_nxt = SYM_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      a_state_r <= SYM_NONE;
      a_ahead_r <= '0;
      b_state_r <= SYM_NONE;
      b_ahead_r <= '0;
    end else begin
      count_r   <= count_nxt;
      a_state_r <= a_state_nxt;
      a_ahead_r <= a_ahead_nxt;
      b_state_r <= b_state_nxt;
      b_ahead_r <= b_ahead_nxt;
    end
  end

  assign o_count    = count_r;
  assign o_b_popped = (b_state_r == SYM_OUT);

  // ==========================================================================
  // Input stream: A once, then B once, other values any number of times
  // ==========================================================================

  always_comb begin
    assume (i_symbol_a != i_symbol_b);
    if (i_rst_n && !i_flush) begin
      assume (!push_a || a_state_r == SYM_NONE);
      assume (!push_b || (b_state_r == SYM_NONE && a_state_r != SYM_NONE));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Neither symbol leaves before its turn, or twice
  p_a_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !pop_a || (a_state_r == SYM_IN && a_ahead_r == '0));

  p_b_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !pop_b || (b_state_r == SYM_IN && b_ahead_r == '0));

  // A symbol that reached the head is presented there
  p_a_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(a_state_r == SYM_IN && a_ahead_r == '0) || (i_head_valid && i_head_data == i_symbol_a));

  p_b_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(b_state_r == SYM_IN && b_ahead_r == '0) || (i_head_valid && i_head_data == i_symbol_b));

  p_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));

endmodule
