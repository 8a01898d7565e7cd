// ============================================================================
// pen_axi_rd_issue.sv : read command split, ID grant and AR channel
// ============================================================================

module pen_axi_rd_issue
  import pen_pkg::*;
#(
    parameter int unsigned PORT_W = $clog2(RD_PORTS),
    parameter int unsigned LEN_W  = $clog2(RD_BURST_MAX) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requester commands
    input  logic    [RD_PORTS-1:0] i_rd_req_valid,
    input  rd_req_t [RD_PORTS-1:0] i_rd_req,
    output logic    [RD_PORTS-1:0] o_rd_req_ready,

    // Burst granted an ID, and ID released by the reorder buffer
    output logic                o_alloc_valid,
    output logic [AXI_ID_W-1:0] o_alloc_id,
    output logic [  PORT_W-1:0] o_alloc_port,
    output logic [   LEN_W-1:0] o_alloc_beats,
    output logic                o_alloc_last,
    input  logic                i_free_valid,
    input  logic [AXI_ID_W-1:0] i_free_id,
    input  logic [  PORT_W-1:0] i_free_port,

    // AXI read address
    output logic [AXI_ID_W-1:0] o_arid,
    output logic [  ADDR_W-1:0] o_araddr,
    output logic [         7:0] o_arlen,
    output logic                o_arvalid,
    input  logic                i_arready,

    output logic o_busy
);

  localparam int unsigned BEAT_SHIFT = $clog2(STRB_W);
  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_SHIFT;
  localparam int unsigned PAGE_BEATS = 4096 / STRB_W;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);
  localparam int unsigned IDS = RD_OUTSTANDING;
  localparam int unsigned HELD_W = $clog2(IDS + 1);

  // ==========================================================================
  // Per-requester split state
  // ==========================================================================

  logic [RD_PORTS-1:0]                  cmd_busy_r;
  logic [RD_PORTS-1:0]                  cmd_busy_nxt;
  logic [RD_PORTS-1:0][BEAT_ADDR_W-1:0] cmd_addr_r;
  logic [RD_PORTS-1:0][BEAT_ADDR_W-1:0] cmd_addr_nxt;
  logic [RD_PORTS-1:0][    BEATS_W-1:0] cmd_left_r;
  logic [RD_PORTS-1:0][    BEATS_W-1:0] cmd_left_nxt;

  logic [RD_PORTS-1:0][       PAGE_W:0] page_left;
  logic [RD_PORTS-1:0][      LEN_W-1:0] burst_cap;
  logic [RD_PORTS-1:0][      LEN_W-1:0] burst_beats;
  logic [RD_PORTS-1:0]                  burst_last;

  // Next burst of each requester
  always_comb begin
    for (int p = 0; p < RD_PORTS; p++) begin
      page_left[p] = (PAGE_W + 1)'(PAGE_BEATS) - {1'b0, cmd_addr_r[p][PAGE_W-1:0]};
      if (page_left[p] < (PAGE_W + 1)'(RD_BURST_MAX)) begin
        burst_cap[p] = page_left[p][LEN_W-1:0];
      end else begin
        burst_cap[p] = LEN_W'(RD_BURST_MAX);
      end
      burst_last[p] = cmd_left_r[p] <= BEATS_W'(burst_cap[p]);
      if (burst_last[p]) begin
        burst_beats[p] = cmd_left_r[p][LEN_W-1:0];
      end else begin
        burst_beats[p] = burst_cap[p];
      end
    end
  end

  // ==========================================================================
  // Arbitration and ID grant
  // ==========================================================================

  logic [     IDS-1:0]             id_free_r;
  logic [     IDS-1:0]             id_free_nxt;
  logic [AXI_ID_W-1:0]             id_pick;
  logic [  PORT_W-1:0]             grant_port;
  logic                            issue_ok;
  logic                            take;
  logic [RD_PORTS-1:0][HELD_W-1:0] held_r;
  logic [RD_PORTS-1:0][HELD_W-1:0] held_nxt;
  logic [RD_PORTS-1:0]             below_cap;
  logic [RD_PORTS-1:0]             eligible;

  always_comb begin
    id_pick = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (id_free_r[i]) begin
        id_pick = AXI_ID_W'(i);
      end
    end
  end

  // The side requesters hold at most RD_SIDE_IDS IDs each, because an ID
  // stays held while its requester keeps its response ready low. Held IDs of
  // a stalled requester would otherwise starve the data path.
  always_comb begin
    for (int p = 0; p < RD_PORTS; p++) begin
      below_cap[p] = (p == RDP_DATA) || (held_r[p] < HELD_W'(RD_SIDE_IDS));
    end
  end

  assign eligible = cmd_busy_r & below_cap;

  // The granted requester's command is picked by compare, because an index
  // into RD_PORTS entries, not a power of two, could read past the last.
  logic [BEAT_ADDR_W-1:0] grant_addr;
  logic [    BEATS_W-1:0] grant_left;
  logic [      LEN_W-1:0] grant_beats;
  logic                   grant_last;

  always_comb begin
    grant_addr  = '0;
    grant_left  = '0;
    grant_beats = '0;
    grant_last  = 1'b0;
    for (int p = 0; p < RD_PORTS; p++) begin
      if (grant_port == PORT_W'(p)) begin
        grant_addr  = cmd_addr_r[p];
        grant_left  = cmd_left_r[p];
        grant_beats = burst_beats[p];
        grant_last  = burst_last[p];
      end
    end
  end
  assign issue_ok = !o_arvalid && (|id_free_r);
  assign take     = issue_ok && (|eligible);

  pen_axi_arb #(
      .N(RD_PORTS)
  ) u_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (eligible),
      .i_take (take),
      .o_index(grant_port)
  );

  // ==========================================================================
  // State update
  // ==========================================================================

  logic                arvalid_nxt;
  logic [AXI_ID_W-1:0] arid_nxt;
  logic [  ADDR_W-1:0] araddr_nxt;
  logic [         7:0] arlen_nxt;

  assign o_rd_req_ready = ~cmd_busy_r & {RD_PORTS{i_rst_n}};

  always_comb begin
    cmd_busy_nxt = cmd_busy_r;
    cmd_addr_nxt = cmd_addr_r;
    cmd_left_nxt = cmd_left_r;
    id_free_nxt  = id_free_r;
    held_nxt     = held_r;
    arvalid_nxt  = o_arvalid;
    arid_nxt     = o_arid;
    araddr_nxt   = o_araddr;
    arlen_nxt    = o_arlen;

    // command intake
    for (int p = 0; p < RD_PORTS; p++) begin
      if (i_rd_req_valid[p] && o_rd_req_ready[p]) begin
        cmd_busy_nxt[p] = 1'b1;
        cmd_addr_nxt[p] = i_rd_req[p].addr[ADDR_W-1:BEAT_SHIFT];
        cmd_left_nxt[p] = i_rd_req[p].beats;
      end
    end

    // burst issue
    if (o_arvalid && i_arready) begin
      arvalid_nxt = 1'b0;
    end
    if (take) begin
      arvalid_nxt              = 1'b1;
      arid_nxt                 = id_pick;
      araddr_nxt               = {grant_addr, BEAT_SHIFT'(0)};
      arlen_nxt                = 8'(grant_beats - 1'b1);
      id_free_nxt[id_pick]     = 1'b0;
      cmd_addr_nxt[grant_port] = grant_addr + BEAT_ADDR_W'(grant_beats);
      cmd_left_nxt[grant_port] = grant_left - BEATS_W'(grant_beats);
      if (grant_last) begin
        cmd_busy_nxt[grant_port] = 1'b0;
      end
    end

    // ID release
    if (i_free_valid) begin
      id_free_nxt[i_free_id] = 1'b1;
    end

    // IDs held by each requester
    for (int p = 0; p < RD_PORTS; p++) begin
      held_nxt[p] = held_r[p] + HELD_W'(take && (grant_port == PORT_W'(p)))
                  - HELD_W'(i_free_valid && (i_free_port == PORT_W'(p)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_busy_r <= '0;
      cmd_addr_r <= '0;
      cmd_left_r <= '0;
      id_free_r  <= '1;
      held_r     <= '0;
      o_arvalid  <= 1'b0;
      o_arid     <= '0;
      o_araddr   <= '0;
      o_arlen    <= '0;
    end else begin
      cmd_busy_r <= cmd_busy_nxt;
      cmd_addr_r <= cmd_addr_nxt;
      cmd_left_r <= cmd_left_nxt;
      id_free_r  <= id_free_nxt;
      held_r     <= held_nxt;
      o_arvalid  <= arvalid_nxt;
      o_arid     <= arid_nxt;
      o_araddr   <= araddr_nxt;
      o_arlen    <= arlen_nxt;
    end
  end

  assign o_alloc_valid = take;
  assign o_alloc_id    = id_pick;
  assign o_alloc_port  = grant_port;
  assign o_alloc_beats = grant_beats;
  assign o_alloc_last  = grant_last;

  assign o_busy        = (|cmd_busy_r) || o_arvalid || !(&id_free_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_port_checks
    a_cmd_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_req_valid[p] && o_rd_req_ready[p])
      |-> (i_rd_req[p].beats != '0 && i_rd_req[p].beats <= BEATS_W'(4097)));

    a_cmd_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_req_valid[p] && o_rd_req_ready[p])
      |-> i_rd_req[p].addr[BEAT_SHIFT-1:0] == '0);

    a_busy_has_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_busy_r[p] |-> cmd_left_r[p] != '0);

    if (p != RDP_DATA) begin : g_side
      a_side_cap :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[p] <= HELD_W'(RD_SIDE_IDS));
    end
  end

  logic [HELD_W-1:0] held_total;

  always_comb begin
    held_total = '0;
    for (int p = 0; p < RD_PORTS; p++) begin
      held_total = held_total + held_r[p];
    end
  end

  a_held_matches_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) HELD_W'($countones(
      ~id_free_r
  )) == held_total);

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> held_r[i_free_port] != '0);

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_arvalid && !i_arready) |=> (o_arvalid && $stable(
      {o_arid, o_araddr, o_arlen}
  )));

  a_ar_burst_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid |-> o_arlen < 8'(RD_BURST_MAX));

  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid |-> ({1'b0, o_araddr[11:BEAT_SHIFT]} + 9'(o_arlen)) < 9'(PAGE_BEATS));

  a_alloc_free_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> id_free_r[id_pick]);

  a_release_busy_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> !id_free_r[i_free_id]);

  a_ar_id_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_arvalid || !id_free_r[o_arid]);

  a_free_after_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_free_valid && o_arvalid && i_free_id == o_arid));

  a_burst_within_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !take || (o_alloc_beats != '0 && BEATS_W'(o_alloc_beats) <= grant_left));

  a_last_on_final_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !take || (o_alloc_last == (BEATS_W'(o_alloc_beats) == grant_left)));

  a_ar_id_of_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |=> o_arid == $past(id_pick));

  a_ar_len_of_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |=> $past(
      o_alloc_beats
  ) == LEN_W'(o_arlen + 1'b1));

endmodule
