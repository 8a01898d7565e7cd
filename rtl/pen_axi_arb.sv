// ============================================================================
// pen_axi_arb.sv : round-robin arbiter of the AXI master
// ============================================================================

module pen_axi_arb #(
    parameter int unsigned N     = 4,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_take,
    output logic [IDX_W-1:0] o_index
);

  // Requesters above the last grant go first
  logic [N-1:0] mask_r;
  logic [N-1:0] mask_nxt;
  logic [N-1:0] masked;
  logic [N-1:0] pool;
  logic [N-1:0] grant;
  logic         seen;

  assign masked = i_req & mask_r;
  assign pool   = (|masked) ? masked : i_req;
  assign grant  = pool & (~pool + 1'b1);

  always_comb begin
    o_index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        o_index = IDX_W'(i);
      end
    end
  end

  always_comb begin
    mask_nxt = mask_r;
    seen     = 1'b0;
    if (i_take && (|i_req)) begin
      for (int i = 0; i < N; i++) begin
        mask_nxt[i] = seen;
        seen        = seen | grant[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else begin
      mask_r <= mask_nxt;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_req) == '0);

  a_grant_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> (|grant));

endmodule
