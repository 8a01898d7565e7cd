// ============================================================================
// pen_axi_rd_issue_fv.sv : proof harness of the AXI read issue stage
// ============================================================================

module pen_axi_rd_issue_fv
  import pen_pkg::*;
#(
    localparam int unsigned PORT_W      = $clog2(RD_PORTS),
    localparam int unsigned LEN_W       = $clog2(RD_BURST_MAX) + 1,
    localparam int unsigned BEAT_SHIFT  = $clog2(STRB_W),
    localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_SHIFT,
    localparam int unsigned IDS         = RD_OUTSTANDING
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic    [RD_PORTS-1:0] i_rd_req_valid,
    input rd_req_t [RD_PORTS-1:0] i_rd_req,
    input logic                   i_free_valid,
    input logic    [AXI_ID_W-1:0] i_free_id,
    input logic    [  PORT_W-1:0] i_free_port,
    input logic                   i_arready
);

  // The initial value marks the first cycle of the proof, which starts in reset

  /* verilator lint_off PROCASSINIT */
  logic                first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  logic [RD_PORTS-1:0] rd_req_ready;
  logic                alloc_valid;
  logic [AXI_ID_W-1:0] alloc_id;
  logic [  PORT_W-1:0] alloc_port;
  logic [   LEN_W-1:0] alloc_beats;
  logic                alloc_last;
  logic [AXI_ID_W-1:0] arid;
  logic [  ADDR_W-1:0] araddr;
  logic [         7:0] arlen;
  logic                arvalid;
  logic                busy;

  // ==========================================================================
  // Unit
  // ==========================================================================

  pen_axi_rd_issue u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_req_valid(i_rd_req_valid),
      .i_rd_req      (i_rd_req),
      .o_rd_req_ready(rd_req_ready),
      .o_alloc_valid (alloc_valid),
      .o_alloc_id    (alloc_id),
      .o_alloc_port  (alloc_port),
      .o_alloc_beats (alloc_beats),
      .o_alloc_last  (alloc_last),
      .i_free_valid  (i_free_valid),
      .i_free_id     (i_free_id),
      .i_free_port   (i_free_port),
      .o_arid        (arid),
      .o_araddr      (araddr),
      .o_arlen       (arlen),
      .o_arvalid     (arvalid),
      .i_arready     (i_arready),
      .o_busy        (busy)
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
    first_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_stall_r <= '0;
      port_busy_r <= '0;
      owned_r     <= '0;
      issued_r    <= '0;
      burst_due_r <= 1'b0;
      ar_stall_r  <= 1'b0;
    end else begin
      req_stall_r <= i_rd_req_valid & ~rd_req_ready;
      burst_due_r <= alloc_valid;
      ar_stall_r  <= arvalid && !i_arready;

      for (int p = 0; p < RD_PORTS; p++) begin
        if (i_rd_req_valid[p] && rd_req_ready[p]) begin
          port_busy_r[p] <= 1'b1;
          exp_addr_r[p]  <= i_rd_req[p].addr[ADDR_W-1:BEAT_SHIFT];
          exp_left_r[p]  <= i_rd_req[p].beats;
        end
      end
      if (alloc_valid) begin
        exp_addr_r[alloc_port] <= exp_addr_r[alloc_port] + BEAT_ADDR_W'(alloc_beats);
        exp_left_r[alloc_port] <= exp_left_r[alloc_port] - BEATS_W'(alloc_beats);
        if (alloc_last) begin
          port_busy_r[alloc_port] <= 1'b0;
        end
      end

      if (alloc_valid) begin
        owned_r[alloc_id] <= 1'b1;
        owner_r[alloc_id] <= alloc_port;
      end
      if (arvalid && i_arready) begin
        issued_r[arid] <= 1'b1;
      end
      if (i_free_valid) begin
        owned_r[i_free_id]  <= 1'b0;
        issued_r[i_free_id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    req_prev_r    <= i_rd_req;
    burst_id_r    <= alloc_id;
    burst_addr_r  <= exp_addr_r[alloc_port];
    burst_beats_r <= alloc_beats;
    ar_id_r       <= arid;
    ar_addr_r     <= araddr;
    ar_len_r      <= arlen;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      for (int p = 0; p < RD_PORTS; p++) begin
        if (req_stall_r[p]) begin
          assume (i_rd_req_valid[p] && i_rd_req[p] == req_prev_r[p]);
        end
        if (i_rd_req_valid[p]) begin
          assume (i_rd_req[p].beats != '0 && i_rd_req[p].beats <= BEATS_W'(4097));
          assume (i_rd_req[p].addr[BEAT_SHIFT-1:0] == '0);
        end
      end
      // The reorder buffer releases only IDs whose burst went out on AR
      if (i_free_valid) begin
        assume (issued_r[i_free_id] && i_free_port == owner_r[i_free_id]);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Exclusive ownership of read IDs
  p_alloc_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !alloc_valid || !owned_r[alloc_id]);

  p_ar_id_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !arvalid || (owned_r[arid] && !issued_r[arid]));

  // A side requester holds at most RD_SIDE_IDS IDs
  logic [RD_PORTS-1:0][$clog2(IDS+1)-1:0] held;

  always_comb begin
    held = '0;
    for (int i = 0; i < IDS; i++) begin
      if (owned_r[i]) begin
        held[owner_r[i]] = held[owner_r[i]] + 1'b1;
      end
    end
  end

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_side
    if (p != RDP_DATA) begin : g_cap
      p_side_cap :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) held[p] <= ($clog2(
          IDS + 1
      ))'(RD_SIDE_IDS));
    end
  end

  // Split of each command: every beat once, in address order
  p_cmd_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_req_valid & rd_req_ready & port_busy_r) == '0);

  p_alloc_port_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !alloc_valid || port_busy_r[alloc_port]);

  p_alloc_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !alloc_valid || (alloc_beats != '0 && alloc_beats <= LEN_W'(RD_BURST_MAX)
                       && BEATS_W'(alloc_beats) <= exp_left_r[alloc_port]));

  p_alloc_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !alloc_valid || alloc_last == (BEATS_W'(alloc_beats) == exp_left_r[alloc_port]));

  p_ar_matches_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !burst_due_r || (arvalid && arid == burst_id_r && araddr == {burst_addr_r, BEAT_SHIFT'(0)}
                       && arlen == 8'(burst_beats_r - 1'b1)));

  // AR channel rules
  p_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ar_stall_r || (arvalid && arid == ar_id_r && araddr == ar_addr_r && arlen == ar_len_r));

  p_ar_burst_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !arvalid || arlen < 8'(RD_BURST_MAX));

  p_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !arvalid || ({1'b0, araddr[11:BEAT_SHIFT]} + 9'(arlen)) < 9'(4096 / STRB_W));

  p_busy_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy || (owned_r == '0 && port_busy_r == '0));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_page_split :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_valid && !alloc_last && alloc_beats < LEN_W'(RD_BURST_MAX));

  c_all_ids :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) issued_r == '1);

endmodule
