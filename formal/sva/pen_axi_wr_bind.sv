// ============================================================================
// pen_axi_wr_bind.sv : binds the AXI write path checker
// ============================================================================

bind pen_axi_wr pen_axi_wr_sva u_axi_wr_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_wr_req_valid (i_wr_req_valid),
    .i_wr_req       (i_wr_req),
    .i_wr_req_ready (o_wr_req_ready),
    .i_wr_beat_valid(i_wr_beat_valid),
    .i_wr_beat_ready(o_wr_beat_ready),
    .i_wr_rsp_valid (o_wr_rsp_valid),
    .i_awid         (o_awid),
    .i_awaddr       (o_awaddr),
    .i_awlen        (o_awlen),
    .i_awvalid      (o_awvalid),
    .i_awready      (i_awready),
    .i_wdata        (o_wdata),
    .i_wstrb        (o_wstrb),
    .i_wlast        (o_wlast),
    .i_wvalid       (o_wvalid),
    .i_wready       (i_wready),
    .i_bid          (i_bid),
    .i_bvalid       (i_bvalid),
    .i_busy         (o_busy)
);
