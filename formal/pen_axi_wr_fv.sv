// ============================================================================
// pen_axi_wr_fv.sv : proof harness of the AXI write path
// ============================================================================

module pen_axi_wr_fv
  import pen_pkg::*;
#(
    localparam int unsigned BEAT_SHIFT  = $clog2(STRB_W),
    localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_SHIFT,
    localparam int unsigned IDS         = WR_OUTSTANDING,
    localparam int unsigned BURSTS_W    = $clog2(IDS + 1),
    localparam int unsigned QUEUE_W     = $clog2(IDS)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic    [WR_PORTS-1:0] i_wr_req_valid,
    input wr_req_t [WR_PORTS-1:0] i_wr_req,
    input logic    [WR_PORTS-1:0] i_wr_beat_valid,
    input logic                   i_awready,
    input logic                   i_wready,
    input logic                   i_bvalid,
    input logic    [AXI_ID_W-1:0] i_bid,
    input logic                   i_berror
);

  // The initial value marks the first cycle of the proof, which starts in reset

  /* verilator lint_off PROCASSINIT */
  logic                    first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  logic     [WR_PORTS-1:0] wr_req_ready;
  wr_beat_t [WR_PORTS-1:0] wr_beat;
  logic     [WR_PORTS-1:0] wr_beat_ready;
  logic     [WR_PORTS-1:0] wr_rsp_valid;
  wr_rsp_t                 wr_rsp;
  logic     [AXI_ID_W-1:0] awid;
  logic     [  ADDR_W-1:0] awaddr;
  logic     [         7:0] awlen;
  logic                    awvalid;
  logic     [  DATA_W-1:0] wdata;
  logic     [  STRB_W-1:0] wstrb;
  logic                    wlast;
  logic                    wvalid;
  logic                    busy;

  // ==========================================================================
  // Unit
  // ==========================================================================

  /* verilator lint_off PINCONNECTEMPTY */
  pen_axi_wr u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_req_valid (i_wr_req_valid),
      .i_wr_req       (i_wr_req),
      .o_wr_req_ready (wr_req_ready),
      .i_wr_beat_valid(i_wr_beat_valid),
      .i_wr_beat      (wr_beat),
      .o_wr_beat_ready(wr_beat_ready),
      .o_wr_rsp_valid (wr_rsp_valid),
      .o_wr_rsp       (wr_rsp),
      .o_awid         (awid),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awvalid      (awvalid),
      .i_awready      (i_awready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .o_wvalid       (wvalid),
      .i_wready       (i_wready),
      .i_bid          (i_bid),
      .i_bresp        ({i_berror, 1'b0}),
      .i_bvalid       (i_bvalid && i_rst_n),
      .o_err          (),
      .o_busy         (busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ==========================================================================
  // Requester model: beat data is the beat address
  // ==========================================================================

  logic    [WR_PORTS-1:0]                  req_stall_r;
  wr_req_t [WR_PORTS-1:0]                  req_prev_r;
  logic    [WR_PORTS-1:0]                  beat_stall_r;
  logic    [WR_PORTS-1:0][BEAT_ADDR_W-1:0] beat_addr_r;
  logic    [WR_PORTS-1:0][   WBEATS_W-1:0] beat_left_r;
  logic    [WR_PORTS-1:0][            3:0] cmd_open_r;

  // Odd beats carry a partial strobe pattern taken from the address
  function automatic logic [STRB_W-1:0] beat_strb(input logic [BEAT_ADDR_W-1:0] addr);
    return addr[0] ? addr[STRB_W-1:0] : '1;
  endfunction

  for (genvar p = 0; p < WR_PORTS; p++) begin : g_beat
    assign wr_beat[p].data = DATA_W'(beat_addr_r[p]);
    assign wr_beat[p].strb = beat_strb(beat_addr_r[p]);
    assign wr_beat[p].last = (beat_left_r[p] == WBEATS_W'(1));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_stall_r  <= '0;
      beat_stall_r <= '0;
      beat_left_r  <= '0;
      cmd_open_r   <= '0;
    end else begin
      req_stall_r  <= i_wr_req_valid & ~wr_req_ready;
      beat_stall_r <= i_wr_beat_valid & ~wr_beat_ready;
      for (int p = 0; p < WR_PORTS; p++) begin
        if (i_wr_beat_valid[p] && wr_beat_ready[p]) begin
          beat_addr_r[p] <= beat_addr_r[p] + 1'b1;
          beat_left_r[p] <= beat_left_r[p] - 1'b1;
        end
        if (i_wr_req_valid[p] && wr_req_ready[p]) begin
          beat_addr_r[p] <= i_wr_req[p].addr[ADDR_W-1:BEAT_SHIFT];
          beat_left_r[p] <= i_wr_req[p].beats;
        end
        cmd_open_r[p] <= cmd_open_r[p] + 4'(i_wr_req_valid[p] && wr_req_ready[p])
                       - 4'(wr_rsp_valid[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    req_prev_r <= i_wr_req;
  end

  // ==========================================================================
  // Memory model: bursts in AW order, one response per burst
  // ==========================================================================

  logic [     IDS-1:0]                  owned_r;
  logic [     IDS-1:0]                  data_done_r;
  logic [     IDS-1:0][BEAT_ADDR_W-1:0] burst_addr_r;
  logic [     IDS-1:0][            7:0] burst_len_r;
  logic [ QUEUE_W-1:0]                  aw_seq_r;
  logic [ QUEUE_W-1:0]                  w_seq_r;
  logic [BURSTS_W-1:0]                  aw_ahead_r;
  logic [         7:0]                  w_beat_r;
  logic [ QUEUE_W-1:0][    QUEUE_W-1:0] seq_id_r;
  logic [ QUEUE_W-1:0]                  w_id;
  logic                                 aw_stall_r;
  logic [AXI_ID_W-1:0]                  aw_id_r;
  logic [  ADDR_W-1:0]                  aw_addr_r;
  logic [         7:0]                  aw_len_r;
  logic                                 w_stall_r;
  logic [  DATA_W-1:0]                  w_data_r;
  logic [  STRB_W-1:0]                  w_strb_r;
  logic                                 w_last_r;
  logic                                 aw_fire;
  logic                                 w_fire;
  logic                                 b_fire;

  assign aw_fire = awvalid && i_awready;
  assign w_fire  = wvalid && i_wready;
  assign b_fire  = i_bvalid && i_rst_n;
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
      aw_stall_r <= awvalid && !i_awready;
      w_stall_r  <= wvalid && !i_wready;
      if (aw_fire) begin
        owned_r[awid[QUEUE_W-1:0]]      <= 1'b1;
        data_done_r[awid[QUEUE_W-1:0]]  <= 1'b0;
        burst_addr_r[awid[QUEUE_W-1:0]] <= awaddr[ADDR_W-1:BEAT_SHIFT];
        burst_len_r[awid[QUEUE_W-1:0]]  <= awlen;
        seq_id_r[aw_seq_r]              <= awid[QUEUE_W-1:0];
        aw_seq_r                        <= aw_seq_r + 1'b1;
      end
      aw_ahead_r <= aw_ahead_r + BURSTS_W'(aw_fire) - BURSTS_W'(w_fire && wlast);
      if (w_fire) begin
        w_beat_r <= wlast ? 8'd0 : w_beat_r + 1'b1;
        if (wlast) begin
          data_done_r[w_id] <= 1'b1;
          w_seq_r           <= w_seq_r + 1'b1;
        end
      end
      if (b_fire) begin
        owned_r[i_bid[QUEUE_W-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    aw_id_r   <= awid;
    aw_addr_r <= awaddr;
    aw_len_r  <= awlen;
    w_data_r  <= wdata;
    w_strb_r  <= wstrb;
    w_last_r  <= wlast;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      for (int p = 0; p < WR_PORTS; p++) begin
        if (req_stall_r[p]) begin
          assume (i_wr_req_valid[p] && i_wr_req[p] == req_prev_r[p]);
        end
        if (beat_stall_r[p]) begin
          assume (i_wr_beat_valid[p]);
        end
        if (i_wr_req_valid[p]) begin
          assume (i_wr_req[p].beats != '0 && i_wr_req[p].beats <= WBEATS_W'(WR_BURST_MAX));
          assume (i_wr_req[p].addr[BEAT_SHIFT-1:0] == '0);
          // One command's beats at a time a port
          assume (beat_left_r[p] == '0);
        end
        if (i_wr_beat_valid[p]) begin
          assume (beat_left_r[p] != '0);
        end
      end
      // A response comes only for a burst whose data is complete
      if (i_bvalid) begin
        assume (i_bid < AXI_ID_W'(IDS));
        assume (owned_r[i_bid[QUEUE_W-1:0]] && data_done_r[i_bid[QUEUE_W-1:0]]);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Exclusive ownership of write IDs, at most eight outstanding
  p_aw_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !awvalid || awid < AXI_ID_W'(IDS));

  p_aw_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !awvalid || !owned_r[awid[QUEUE_W-1:0]]);

  // Channel stability under backpressure
  p_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !aw_stall_r || (awvalid && awid == aw_id_r && awaddr == aw_addr_r && awlen == aw_len_r));

  p_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !w_stall_r || (wvalid && wdata == w_data_r && wstrb == w_strb_r && wlast == w_last_r));

  // Burst shape
  p_aw_burst_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !awvalid || awlen < 8'(WR_BURST_MAX));

  p_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !awvalid || ({1'b0, awaddr[11:BEAT_SHIFT]} + 9'(awlen)) < 9'(4096 / STRB_W));

  // Data follows its address, every beat once and in order
  p_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wvalid || aw_ahead_r != '0);

  p_w_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wvalid || wdata == DATA_W'(burst_addr_r[w_id] + BEAT_ADDR_W'(w_beat_r)));

  p_w_strb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wvalid || wstrb == beat_strb(
      burst_addr_r[w_id] + BEAT_ADDR_W'(w_beat_r)
  ));

  p_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wvalid || wlast == (w_beat_r == burst_len_r[w_id]));

  // One response a command, never ahead of the command
  for (genvar p = 0; p < WR_PORTS; p++) begin : g_rsp
    p_rsp_has_cmd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !wr_rsp_valid[p] || cmd_open_r[p] != '0);
  end

  p_rsp_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_rsp_valid != 2'b11);

  p_busy_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy || owned_r == '0);

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_eight_outstanding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) owned_r == '1);

  c_error_response :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_rsp_valid[1] && wr_rsp.bus_error && cmd_open_r[1] == 4'd1);

endmodule
