// ============================================================================
// pen_axi_wr_sva.sv : AXI write path checker bound into pen_axi_wr
// ============================================================================

module pen_axi_wr_sva
  import pen_pkg::*;
#(
    parameter  int unsigned OPEN_W      = 8,
    localparam int unsigned BEAT_SHIFT  = $clog2(STRB_W),
    localparam int unsigned IDS         = WR_OUTSTANDING,
    localparam int unsigned BURSTS_W    = $clog2(IDS + 1),
    localparam int unsigned QUEUE_W     = $clog2(IDS)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic     [WR_PORTS-1:0] i_wr_req_valid,
    input wr_req_t  [WR_PORTS-1:0] i_wr_req,
    input logic     [WR_PORTS-1:0] i_wr_req_ready,
    input logic     [WR_PORTS-1:0] i_wr_beat_valid,
    input logic     [WR_PORTS-1:0] i_wr_beat_ready,
    input logic     [WR_PORTS-1:0] i_wr_rsp_valid,
    input logic     [AXI_ID_W-1:0] i_awid,
    input logic     [  ADDR_W-1:0] i_awaddr,
    input logic     [         7:0] i_awlen,
    input logic                    i_awvalid,
    input logic                    i_awready,
    input logic     [  DATA_W-1:0] i_wdata,
    input logic     [  STRB_W-1:0] i_wstrb,
    input logic                    i_wlast,
    input logic                    i_wvalid,
    input logic                    i_wready,
    input logic     [AXI_ID_W-1:0] i_bid,
    input logic                    i_bvalid,
    input logic                    i_busy
);

  // ==========================================================================
  // Requesters
  // ==========================================================================

  logic    [WR_PORTS-1:0]             req_stall_r;
  wr_req_t [WR_PORTS-1:0]             req_prev_r;
  logic    [WR_PORTS-1:0]             beat_stall_r;
  logic    [WR_PORTS-1:0][OPEN_W-1:0] cmd_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_stall_r  <= '0;
      beat_stall_r <= '0;
      cmd_open_r   <= '0;
    end else begin
      req_stall_r  <= i_wr_req_valid & ~i_wr_req_ready;
      beat_stall_r <= i_wr_beat_valid & ~i_wr_beat_ready;
      for (int p = 0; p < WR_PORTS; p++) begin
        cmd_open_r[p] <= cmd_open_r[p] + OPEN_W'(i_wr_req_valid[p] && i_wr_req_ready[p])
                       - OPEN_W'(i_wr_rsp_valid[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    req_prev_r <= i_wr_req;
  end

  // ==========================================================================
  // Memory side: bursts in AW order, one response per burst
  // ==========================================================================

  logic [     IDS-1:0]               owned_r;
  logic [     IDS-1:0]               data_done_r;
  logic [     IDS-1:0][         7:0] burst_len_r;
  logic [ QUEUE_W-1:0]               aw_seq_r;
  logic [ QUEUE_W-1:0]               w_seq_r;
  logic [BURSTS_W-1:0]               aw_ahead_r;
  logic [         7:0]               w_beat_r;
  logic [     IDS-1:0][QUEUE_W-1:0]  seq_id_r;
  logic [ QUEUE_W-1:0]               w_id;
  logic                              aw_stall_r;
  logic [AXI_ID_W-1:0]               aw_id_r;
  logic [  ADDR_W-1:0]               aw_addr_r;
  logic [         7:0]               aw_len_r;
  logic                              w_stall_r;
  logic [  DATA_W-1:0]               w_data_r;
  logic [  STRB_W-1:0]               w_strb_r;
  logic                              w_last_r;
  logic                              aw_fire;
  logic                              w_fire;

  assign aw_fire = i_awvalid && i_awready;
  assign w_fire  = i_wvalid && i_wready;
  assign w_id    = seq_id_r[w_seq_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r     <= '0;
      data_done_r <= '0;
      aw_seq_r    <= '0;
      w_seq_r     <= '0;
      aw_ahead_r  <= '0;
      w_beat_r    <= '0;
      aw_stall_r  <= 1'b0;
      w_stall_r   <= 1'b0;
    end else begin
      aw_stall_r <= i_awvalid && !i_awready;
      w_stall_r  <= i_wvalid && !i_wready;
      if (aw_fire) begin
        owned_r[i_awid[QUEUE_W-1:0]]     <= 1'b1;
        data_done_r[i_awid[QUEUE_W-1:0]] <= 1'b0;
        burst_len_r[i_awid[QUEUE_W-1:0]] <= i_awlen;
        seq_id_r[aw_seq_r]               <= i_awid[QUEUE_W-1:0];
        aw_seq_r                         <= aw_seq_r + 1'b1;
      end
      aw_ahead_r <= aw_ahead_r + BURSTS_W'(aw_fire) - BURSTS_W'(w_fire && i_wlast);
      if (w_fire) begin
        w_beat_r <= i_wlast ? 8'd0 : w_beat_r + 1'b1;
        if (i_wlast) begin
          data_done_r[w_id] <= 1'b1;
          w_seq_r           <= w_seq_r + 1'b1;
        end
      end
      if (i_bvalid) begin
        owned_r[i_bid[QUEUE_W-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    aw_id_r   <= i_awid;
    aw_addr_r <= i_awaddr;
    aw_len_r  <= i_awlen;
    w_data_r  <= i_wdata;
    w_strb_r  <= i_wstrb;
    w_last_r  <= i_wlast;
  end

  // ==========================================================================
  // Neighbour rules
  // ==========================================================================

  for (genvar p = 0; p < WR_PORTS; p++) begin : g_port
    e_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !req_stall_r[p] || (i_wr_req_valid[p] && i_wr_req[p] == req_prev_r[p]));

    e_beat_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !beat_stall_r[p] || i_wr_beat_valid[p]);

    e_req_shape :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_wr_req_valid[p] || (i_wr_req[p].beats != '0
                               && i_wr_req[p].beats <= WBEATS_W'(WR_BURST_MAX)
                               && i_wr_req[p].addr[BEAT_SHIFT-1:0] == '0));
  end

  // A response comes only for a burst whose data is complete
  e_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_bvalid || (i_bid < AXI_ID_W'(IDS) && owned_r[i_bid[QUEUE_W-1:0]]
                    && data_done_r[i_bid[QUEUE_W-1:0]]));

  // ==========================================================================
  // Exclusive ownership of write IDs, at most eight outstanding
  // ==========================================================================

  p_aw_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_awvalid || i_awid < AXI_ID_W'(IDS));

  p_aw_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_awvalid || !owned_r[i_awid[QUEUE_W-1:0]]);

  // ==========================================================================
  // Channel stability and burst shape
  // ==========================================================================

  p_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !aw_stall_r || (i_awvalid && i_awid == aw_id_r && i_awaddr == aw_addr_r
                      && i_awlen == aw_len_r));

  p_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !w_stall_r || (i_wvalid && i_wdata == w_data_r && i_wstrb == w_strb_r
                     && i_wlast == w_last_r));

  p_aw_burst_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_awvalid || i_awlen < 8'(WR_BURST_MAX));

  p_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_awvalid || ({1'b0, i_awaddr[11:BEAT_SHIFT]} + 9'(i_awlen)) < 9'(4096 / STRB_W));

  // ==========================================================================
  // Data follows its address, with WLAST on the last beat only
  // ==========================================================================

  p_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wvalid || aw_ahead_r != '0);

  p_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_wvalid || i_wlast == (w_beat_r == burst_len_r[w_id]));

  // ==========================================================================
  // One response a command, never ahead of the command
  // ==========================================================================

  for (genvar p = 0; p < WR_PORTS; p++) begin : g_rsp
    p_rsp_has_cmd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_wr_rsp_valid[p] || cmd_open_r[p] != '0);
  end

  p_rsp_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_rsp_valid & (i_wr_rsp_valid - 1'b1)) == '0);

  p_busy_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy || owned_r == '0);

endmodule
