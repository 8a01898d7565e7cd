// ============================================================================
// pen_axi_rd_issue_sva.sv : read issue checker bound into pen_axi_rd_issue
// ============================================================================

module pen_axi_rd_issue_sva
  import pen_pkg::*;
#(
    parameter  int unsigned PORT_W      = $clog2(RD_PORTS),
    parameter  int unsigned LEN_W       = $clog2(RD_BURST_MAX) + 1,
    localparam int unsigned BEAT_SHIFT  = $clog2(STRB_W),
    localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_SHIFT,
    localparam int unsigned IDS         = RD_OUTSTANDING,
    localparam int unsigned HELD_W      = $clog2(IDS + 1)
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic    [RD_PORTS-1:0]                  i_rd_req_valid,
    input rd_req_t [RD_PORTS-1:0]                  i_rd_req,
    input logic    [RD_PORTS-1:0]                  i_rd_req_ready,
    input logic                                    i_alloc_valid,
    input logic    [AXI_ID_W-1:0]                  i_alloc_id,
    input logic    [  PORT_W-1:0]                  i_alloc_port,
    input logic    [   LEN_W-1:0]                  i_alloc_beats,
    input logic                                    i_alloc_last,
    input logic                                    i_free_valid,
    input logic    [AXI_ID_W-1:0]                  i_free_id,
    input logic    [  PORT_W-1:0]                  i_free_port,
    input logic    [AXI_ID_W-1:0]                  i_arid,
    input logic    [  ADDR_W-1:0]                  i_araddr,
    input logic    [         7:0]                  i_arlen,
    input logic                                    i_arvalid,
    input logic                                    i_arready,
    input logic                                    i_busy,
    input logic    [     IDS-1:0]                  i_id_free,
    input logic    [RD_PORTS-1:0][     HELD_W-1:0] i_held,
    input logic    [RD_PORTS-1:0]                  i_cmd_busy,
    input logic    [RD_PORTS-1:0][BEAT_ADDR_W-1:0] i_cmd_addr,
    input logic    [RD_PORTS-1:0][    BEATS_W-1:0] i_cmd_left
);

  // ==========================================================================
  // Reference state
  // ==========================================================================

  logic    [   RD_PORTS-1:0]                  req_stall_r;
  rd_req_t [   RD_PORTS-1:0]                  req_prev_r;
  logic    [   RD_PORTS-1:0]                  port_busy_r;
  logic    [   RD_PORTS-1:0][BEAT_ADDR_W-1:0] exp_addr_r;
  logic    [   RD_PORTS-1:0][    BEATS_W-1:0] exp_left_r;
  logic    [        IDS-1:0]                  owned_r;
  logic    [        IDS-1:0]                  issued_r;
  logic    [        IDS-1:0][     PORT_W-1:0] owner_r;
  logic                                       burst_due_r;
  logic    [   AXI_ID_W-1:0]                  burst_id_r;
  logic    [BEAT_ADDR_W-1:0]                  burst_addr_r;
  logic    [      LEN_W-1:0]                  burst_beats_r;
  logic                                       ar_stall_r;
  logic    [   AXI_ID_W-1:0]                  ar_id_r;
  logic    [     ADDR_W-1:0]                  ar_addr_r;
  logic    [            7:0]                  ar_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_stall_r <= '0;
      port_busy_r <= '0;
      owned_r     <= '0;
      issued_r    <= '0;
      burst_due_r <= 1'b0;
      ar_stall_r  <= 1'b0;
    end else begin
      req_stall_r <= i_rd_req_valid & ~i_rd_req_ready;
      burst_due_r <= i_alloc_valid;
      ar_stall_r  <= i_arvalid && !i_arready;

      for (int p = 0; p < RD_PORTS; p++) begin
        if (i_rd_req_valid[p] && i_rd_req_ready[p]) begin
          port_busy_r[p] <= 1'b1;
          exp_addr_r[p]  <= i_rd_req[p].addr[ADDR_W-1:BEAT_SHIFT];
          exp_left_r[p]  <= i_rd_req[p].beats;
        end
      end
      if (i_alloc_valid) begin
        exp_addr_r[i_alloc_port] <= exp_addr_r[i_alloc_port] + BEAT_ADDR_W'(i_alloc_beats);
        exp_left_r[i_alloc_port] <= exp_left_r[i_alloc_port] - BEATS_W'(i_alloc_beats);
        if (i_alloc_last) begin
          port_busy_r[i_alloc_port] <= 1'b0;
        end
      end

      if (i_alloc_valid) begin
        owned_r[i_alloc_id] <= 1'b1;
        owner_r[i_alloc_id] <= i_alloc_port;
      end
      if (i_arvalid && i_arready) begin
        issued_r[i_arid] <= 1'b1;
      end
      if (i_free_valid) begin
        owned_r[i_free_id]  <= 1'b0;
        issued_r[i_free_id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    req_prev_r    <= i_rd_req;
    burst_id_r    <= i_alloc_id;
    burst_addr_r  <= exp_addr_r[i_alloc_port];
    burst_beats_r <= i_alloc_beats;
    ar_id_r       <= i_arid;
    ar_addr_r     <= i_araddr;
    ar_len_r      <= i_arlen;
  end

  // IDs each requester owns
  logic [RD_PORTS-1:0][HELD_W-1:0] owned_count;

  always_comb begin
    for (int p = 0; p < RD_PORTS; p++) begin
      owned_count[p] = '0;
      for (int id = 0; id < IDS; id++) begin
        owned_count[p] = owned_count[p] + HELD_W'(owned_r[id] && (owner_r[id] == PORT_W'(p)));
      end
    end
  end

  // ==========================================================================
  // Neighbour rules
  // ==========================================================================

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_port
    e_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !req_stall_r[p] || (i_rd_req_valid[p] && i_rd_req[p] == req_prev_r[p]));

    e_req_shape :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_rd_req_valid[p] || (i_rd_req[p].beats != '0 && i_rd_req[p].beats <= BEATS_W'(4097)
                               && i_rd_req[p].addr[BEAT_SHIFT-1:0] == '0));
  end

  // The reorder buffer releases only IDs whose burst went out on AR
  e_free_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_free_valid || (issued_r[i_free_id] && i_free_port == owner_r[i_free_id]));

  // ==========================================================================
  // Exclusive ownership of read IDs
  // ==========================================================================

  p_id_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_alloc_valid || !owned_r[i_alloc_id]);

  p_id_ar_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_arvalid || (owned_r[i_arid] && !issued_r[i_arid]));

  p_id_busy_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_busy || (owned_r == '0 && port_busy_r == '0));

  // ==========================================================================
  // Side requesters' cap of RD_SIDE_IDS
  // ==========================================================================

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_cap
    if (p != RDP_DATA) begin : g_side
      p_cap_side :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          owned_count[p] <= HELD_W'(RD_SIDE_IDS));
    end

    h_cap_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_held[p] == owned_count[p]);
  end

  h_cap_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_id_free == ~owned_r);

  h_cap_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issued_r & ~owned_r) == '0);

  // ==========================================================================
  // Split of each command: every beat once, in address order
  // ==========================================================================

  p_split_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_req_valid & i_rd_req_ready & port_busy_r) == '0);

  p_split_port_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_alloc_valid || port_busy_r[i_alloc_port]);

  p_split_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_alloc_valid || (i_alloc_beats != '0 && i_alloc_beats <= LEN_W'(RD_BURST_MAX)
                         && BEATS_W'(i_alloc_beats) <= exp_left_r[i_alloc_port]));

  p_split_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_alloc_valid || i_alloc_last == (BEATS_W'(i_alloc_beats) == exp_left_r[i_alloc_port]));

  p_split_ar_of_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !burst_due_r || (i_arvalid && i_arid == burst_id_r
                       && i_araddr == {burst_addr_r, BEAT_SHIFT'(0)}
                       && i_arlen == 8'(burst_beats_r - 1'b1)));

  // The unit's command registers hold the reference state of each busy
  // requester: what is left of its command is never empty and starts at the
  // next beat address. With these the split properties are inductive.
  h_split_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_busy == port_busy_r);

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_split
    h_split_cmd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !port_busy_r[p] || (exp_left_r[p] != '0 && i_cmd_left[p] == exp_left_r[p]
                            && i_cmd_addr[p] == exp_addr_r[p]));
  end

  // ==========================================================================
  // AR channel rules
  // ==========================================================================

  p_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ar_stall_r || (i_arvalid && i_arid == ar_id_r && i_araddr == ar_addr_r
                      && i_arlen == ar_len_r));

  p_ar_burst_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_arvalid || i_arlen < 8'(RD_BURST_MAX));

  p_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_arvalid || ({1'b0, i_araddr[11:BEAT_SHIFT]} + 9'(i_arlen)) < 9'(4096 / STRB_W));

endmodule
