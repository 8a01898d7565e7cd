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
  // Checker, the one bound into the unit in simulation
  // ==========================================================================

  pen_axi_wr_sva #(
      .OPEN_W(4)
  ) u_sva (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_req_valid (i_wr_req_valid),
      .i_wr_req       (i_wr_req),
      .i_wr_req_ready (wr_req_ready),
      .i_wr_beat_valid(i_wr_beat_valid),
      .i_wr_beat_ready(wr_beat_ready),
      .i_wr_rsp_valid (wr_rsp_valid),
      .i_awid         (awid),
      .i_awaddr       (awaddr),
      .i_awlen        (awlen),
      .i_awvalid      (awvalid),
      .i_awready      (i_awready),
      .i_wdata        (wdata),
      .i_wstrb        (wstrb),
      .i_wlast        (wlast),
      .i_wvalid       (wvalid),
      .i_wready       (i_wready),
      .i_bid          (i_bid),
      .i_bvalid       (i_bvalid && i_rst_n),
      .i_busy         (busy)
  );

  // ==========================================================================
  // Requester model: beat data is the beat address
  // ==========================================================================

  logic [WR_PORTS-1:0][BEAT_ADDR_W-1:0] beat_addr_r;
  logic [WR_PORTS-1:0][   WBEATS_W-1:0] beat_left_r;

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
      beat_left_r <= '0;
    end else begin
      for (int p = 0; p < WR_PORTS; p++) begin
        if (i_wr_beat_valid[p] && wr_beat_ready[p]) begin
          beat_addr_r[p] <= beat_addr_r[p] + 1'b1;
          beat_left_r[p] <= beat_left_r[p] - 1'b1;
        end
        if (i_wr_req_valid[p] && wr_req_ready[p]) begin
          beat_addr_r[p] <= i_wr_req[p].addr[ADDR_W-1:BEAT_SHIFT];
          beat_left_r[p] <= i_wr_req[p].beats;
        end
      end
    end
  end

  // Start address of each burst, for the data of its beats
  logic [IDS-1:0][BEAT_ADDR_W-1:0] burst_addr_r;
  logic [QUEUE_W-1:0]              w_id;
  logic [7:0]                      w_beat;

  assign w_id   = u_sva.w_id;
  assign w_beat = u_sva.w_beat_r;

  always_ff @(posedge i_clk) begin
    if (awvalid && i_awready) begin
      burst_addr_r[awid[QUEUE_W-1:0]] <= awaddr[ADDR_W-1:BEAT_SHIFT];
    end
  end

  // ==========================================================================
  // Environment: the checker's neighbour rules, one command a port at a time
  // ==========================================================================

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      for (int p = 0; p < WR_PORTS; p++) begin
        if (u_sva.req_stall_r[p]) begin
          assume (i_wr_req_valid[p] && i_wr_req[p] == u_sva.req_prev_r[p]);
        end
        if (u_sva.beat_stall_r[p]) begin
          assume (i_wr_beat_valid[p]);
        end
        if (i_wr_req_valid[p]) begin
          assume (i_wr_req[p].beats != '0 && i_wr_req[p].beats <= WBEATS_W'(WR_BURST_MAX));
          assume (i_wr_req[p].addr[BEAT_SHIFT-1:0] == '0);
          assume (beat_left_r[p] == '0);
        end
        if (i_wr_beat_valid[p]) begin
          assume (beat_left_r[p] != '0);
        end
      end
      if (i_bvalid) begin
        assume (i_bid < AXI_ID_W'(IDS));
        assume (u_sva.owned_r[i_bid[QUEUE_W-1:0]] && u_sva.data_done_r[i_bid[QUEUE_W-1:0]]);
      end
    end
  end

  // ==========================================================================
  // Properties that need the requester's data pattern
  // ==========================================================================

  // Every beat once and in order, with its own strobes
  p_w_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wvalid || wdata == DATA_W'(burst_addr_r[w_id] + BEAT_ADDR_W'(w_beat)));

  p_w_strb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wvalid || wstrb == beat_strb(
      burst_addr_r[w_id] + BEAT_ADDR_W'(w_beat)
  ));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_eight_outstanding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_sva.owned_r == '1);

  c_error_response :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_rsp_valid[1] && wr_rsp.bus_error && u_sva.cmd_open_r[1] == 4'd1);

  c_state_error_response :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_rsp_valid[WRP_STATE] && wr_rsp.bus_error && u_sva.cmd_open_r[WRP_DATA] != '0);

endmodule
