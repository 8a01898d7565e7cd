// ============================================================================
// pen_axi.sv : AXI4 master with read reorder buffer
// ============================================================================

module pen_axi
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Read requesters
    input  logic    [RD_PORTS-1:0] i_rd_req_valid,
    input  rd_req_t [RD_PORTS-1:0] i_rd_req,
    output logic    [RD_PORTS-1:0] o_rd_req_ready,
    output logic    [RD_PORTS-1:0] o_rd_rsp_valid,
    output rd_rsp_t [RD_PORTS-1:0] o_rd_rsp,
    input  logic    [RD_PORTS-1:0] i_rd_rsp_ready,

    // Write requesters
    input  logic     [WR_PORTS-1:0] i_wr_req_valid,
    input  wr_req_t  [WR_PORTS-1:0] i_wr_req,
    output logic     [WR_PORTS-1:0] o_wr_req_ready,
    input  logic     [WR_PORTS-1:0] i_wr_beat_valid,
    input  wr_beat_t [WR_PORTS-1:0] i_wr_beat,
    output logic     [WR_PORTS-1:0] o_wr_beat_ready,
    output logic     [WR_PORTS-1:0] o_wr_rsp_valid,
    output wr_rsp_t                 o_wr_rsp,

    // AXI4 write address
    output logic [AXI_ID_W-1:0] o_awid,
    output logic [  ADDR_W-1:0] o_awaddr,
    output logic [         7:0] o_awlen,
    output logic [         2:0] o_awsize,
    output logic [         1:0] o_awburst,
    output logic [         3:0] o_awcache,
    output logic [         2:0] o_awprot,
    output logic                o_awvalid,
    input  logic                i_awready,

    // AXI4 write data
    output logic [DATA_W-1:0] o_wdata,
    output logic [STRB_W-1:0] o_wstrb,
    output logic              o_wlast,
    output logic              o_wvalid,
    input  logic              i_wready,

    // AXI4 write response
    input  logic [AXI_ID_W-1:0] i_bid,
    input  logic [         1:0] i_bresp,
    input  logic                i_bvalid,
    output logic                o_bready,

    // AXI4 read address
    output logic [AXI_ID_W-1:0] o_arid,
    output logic [  ADDR_W-1:0] o_araddr,
    output logic [         7:0] o_arlen,
    output logic [         2:0] o_arsize,
    output logic [         1:0] o_arburst,
    output logic [         3:0] o_arcache,
    output logic [         2:0] o_arprot,
    output logic                o_arvalid,
    input  logic                i_arready,

    // AXI4 read data
    input  logic [AXI_ID_W-1:0] i_rid,
    input  logic [  DATA_W-1:0] i_rdata,
    input  logic [         1:0] i_rresp,
    input  logic                i_rlast,
    input  logic                i_rvalid,
    output logic                o_rready,

    // Status
    output logic                 o_idle,
    output logic [          1:0] o_bus_err_cnt,
    output logic [ECC_CNT_W-1:0] o_ecc_ce,
    output logic [ECC_CNT_W-1:0] o_ecc_ue
);

  localparam int unsigned RD_PORT_W = $clog2(RD_PORTS);
  localparam int unsigned RD_LEN_W = $clog2(RD_BURST_MAX) + 1;

  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;

  // ==========================================================================
  // Read path
  // ==========================================================================

  logic                 alloc_valid;
  logic [ AXI_ID_W-1:0] alloc_id;
  logic [RD_PORT_W-1:0] alloc_port;
  logic [ RD_LEN_W-1:0] alloc_beats;
  logic                 alloc_last;
  logic                 free_valid;
  logic [ AXI_ID_W-1:0] free_id;
  logic [RD_PORT_W-1:0] free_port;
  logic                 arvalid;
  logic                 rd_issue_busy;
  logic                 rd_rob_busy;
  logic                 rd_err;
  logic                 rob_ce;
  logic                 rob_ue;

  pen_axi_rd_issue u_rd_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_req_valid(i_rd_req_valid),
      .i_rd_req      (i_rd_req),
      .o_rd_req_ready(o_rd_req_ready),
      .o_alloc_valid (alloc_valid),
      .o_alloc_id    (alloc_id),
      .o_alloc_port  (alloc_port),
      .o_alloc_beats (alloc_beats),
      .o_alloc_last  (alloc_last),
      .i_free_valid  (free_valid),
      .i_free_id     (free_id),
      .i_free_port   (free_port),
      .o_arid        (o_arid),
      .o_araddr      (o_araddr),
      .o_arlen       (o_arlen),
      .o_arvalid     (arvalid),
      .i_arready     (i_arready),
      .o_busy        (rd_issue_busy)
  );

  pen_axi_rob u_rob (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc_valid (alloc_valid),
      .i_alloc_id    (alloc_id),
      .i_alloc_port  (alloc_port),
      .i_alloc_beats (alloc_beats),
      .i_alloc_last  (alloc_last),
      .o_free_valid  (free_valid),
      .o_free_id     (free_id),
      .o_free_port   (free_port),
      .i_rid         (i_rid),
      .i_rdata       (i_rdata),
      .i_rresp       (i_rresp),
      .i_rlast       (i_rlast),
      .i_rvalid      (i_rvalid && o_rready),
      .o_rd_rsp_valid(o_rd_rsp_valid),
      .o_rd_rsp      (o_rd_rsp),
      .i_rd_rsp_ready(i_rd_rsp_ready),
      .o_err_burst   (rd_err),
      .o_ecc_ce      (rob_ce),
      .o_ecc_ue      (rob_ue),
      .o_busy        (rd_rob_busy)
  );

  // ==========================================================================
  // Write path
  // ==========================================================================

  logic awvalid;
  logic wr_busy;
  logic wr_err;

  pen_axi_wr u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_req_valid (i_wr_req_valid),
      .i_wr_req       (i_wr_req),
      .o_wr_req_ready (o_wr_req_ready),
      .i_wr_beat_valid(i_wr_beat_valid),
      .i_wr_beat      (i_wr_beat),
      .o_wr_beat_ready(o_wr_beat_ready),
      .o_wr_rsp_valid (o_wr_rsp_valid),
      .o_wr_rsp       (o_wr_rsp),
      .o_awid         (o_awid),
      .o_awaddr       (o_awaddr),
      .o_awlen        (o_awlen),
      .o_awvalid      (awvalid),
      .i_awready      (i_awready),
      .o_wdata        (o_wdata),
      .o_wstrb        (o_wstrb),
      .o_wlast        (o_wlast),
      .o_wvalid       (o_wvalid),
      .i_wready       (i_wready),
      .i_bid          (i_bid),
      .i_bresp        (i_bresp),
      .i_bvalid       (i_bvalid && o_bready),
      .o_err          (wr_err),
      .o_busy         (wr_busy)
  );

  // ==========================================================================
  // AXI constants and reset gating
  // ==========================================================================

  // The valid registers hold their value in the first cycle of reset, so
  // they are gated with the reset input to keep the bus quiet in that cycle.
  assign o_arvalid     = arvalid && i_rst_n;
  assign o_awvalid     = awvalid && i_rst_n;
  assign o_rready      = i_rst_n;
  assign o_bready      = i_rst_n;

  assign o_arsize      = AXI_SIZE_16;
  assign o_arburst     = AXI_INCR;
  assign o_arcache     = AXI_CACHE;
  assign o_arprot      = AXI_PROT;
  assign o_awsize      = AXI_SIZE_16;
  assign o_awburst     = AXI_INCR;
  assign o_awcache     = AXI_CACHE;
  assign o_awprot      = AXI_PROT;

  // ==========================================================================
  // Status
  // ==========================================================================

  assign o_idle        = !(rd_issue_busy || rd_rob_busy || wr_busy);
  assign o_bus_err_cnt = 2'(rd_err) + 2'(wr_err);
  assign o_ecc_ce      = ECC_CNT_W'(rob_ce);
  assign o_ecc_ue      = ECC_CNT_W'(rob_ue);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_arvalid || o_awvalid || o_wvalid || o_rready || o_bready
                   || (|o_rd_req_ready) || (|o_rd_rsp_valid) || (|o_wr_req_ready)
                   || (|o_wr_beat_ready)));

  a_ready_out_of_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rready && o_bready);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_idle || !(o_arvalid || o_awvalid || o_wvalid || (|o_rd_rsp_valid) || (|o_wr_rsp_valid)));

  // Memory answers only what was issued, so a beat or response seen while
  // idle shows a transfer that o_idle did not count.
  a_idle_no_read_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rvalid || !o_idle);

  a_idle_no_write_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bvalid || !o_idle);

endmodule
