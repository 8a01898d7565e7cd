// ============================================================================
// pen_axi_rd_fv.sv : read delivery harness of the AXI master
// ============================================================================

module pen_axi_rd_fv
  import pen_pkg::*;
#(
    localparam int unsigned BEAT_SHIFT  = $clog2(STRB_W),
    localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_SHIFT,
    localparam int unsigned IDS         = RD_OUTSTANDING
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic    [RD_PORTS-1:0] i_rd_req_valid,
    input rd_req_t [RD_PORTS-1:0] i_rd_req,
    input logic    [RD_PORTS-1:0] i_rd_rsp_ready,
    input logic                   i_arready,
    input logic                   i_rvalid,
    input logic    [AXI_ID_W-1:0] i_rid
);

  // The initial value marks the first cycle of the proof, which starts in reset

  /* verilator lint_off PROCASSINIT */
  logic                   first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic                   error_enable_r;

  logic    [RD_PORTS-1:0] rd_req_ready;
  logic    [RD_PORTS-1:0] rd_rsp_valid;
  rd_rsp_t [RD_PORTS-1:0] rd_rsp;
  logic    [AXI_ID_W-1:0] arid;
  logic    [  ADDR_W-1:0] araddr;
  logic    [         7:0] arlen;
  logic                   arvalid;
  logic                   rready;
  logic    [  DATA_W-1:0] rdata;
  logic    [         1:0] rresp;
  logic                   rlast;
  logic                   idle;

  // ==========================================================================
  // Unit, write side idle
  // ==========================================================================

  /* verilator lint_off PINCONNECTEMPTY */
  pen_axi u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_req_valid (i_rd_req_valid),
      .i_rd_req       (i_rd_req),
      .o_rd_req_ready (rd_req_ready),
      .o_rd_rsp_valid (rd_rsp_valid),
      .o_rd_rsp       (rd_rsp),
      .i_rd_rsp_ready (i_rd_rsp_ready),
      .i_wr_req_valid ('0),
      .i_wr_req       ('0),
      .o_wr_req_ready (),
      .i_wr_beat_valid('0),
      .i_wr_beat      ('0),
      .o_wr_beat_ready(),
      .o_wr_rsp_valid (),
      .o_wr_rsp       (),
      .o_awid         (),
      .o_awaddr       (),
      .o_awlen        (),
      .o_awsize       (),
      .o_awburst      (),
      .o_awcache      (),
      .o_awprot       (),
      .o_awvalid      (),
      .i_awready      (1'b0),
      .o_wdata        (),
      .o_wstrb        (),
      .o_wlast        (),
      .o_wvalid       (),
      .i_wready       (1'b0),
      .i_bid          ('0),
      .i_bresp        ('0),
      .i_bvalid       (1'b0),
      .o_bready       (),
      .o_arid         (arid),
      .o_araddr       (araddr),
      .o_arlen        (arlen),
      .o_arsize       (),
      .o_arburst      (),
      .o_arcache      (),
      .o_arprot       (),
      .o_arvalid      (arvalid),
      .i_arready      (i_arready),
      .i_rid          (i_rid),
      .i_rdata        (rdata),
      .i_rresp        (rresp),
      .i_rlast        (rlast),
      .i_rvalid       (i_rvalid),
      .o_rready       (rready),
      .o_idle         (idle),
      .o_bus_err_cnt  (),
      .o_ecc_ce       (),
      .o_ecc_ue       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Memory model: each outstanding ID returns its beats, any ID order
  // ==========================================================================

  logic [IDS-1:0]                  slave_live_r;
  logic [IDS-1:0][BEAT_ADDR_W-1:0] slave_addr_r;
  logic [IDS-1:0][            8:0] slave_left_r;
  logic                            r_beat;

  // Beat data is its own address, and an error marks odd addresses when enabled
  function automatic logic beat_error(input logic [BEAT_ADDR_W-1:0] addr, input logic enable);
    return enable && addr[0];
  endfunction

  assign r_beat = i_rvalid && rready;
  assign rdata  = DATA_W'(slave_addr_r[i_rid]);
  assign rresp  = {beat_error(slave_addr_r[i_rid], error_enable_r), 1'b0};
  assign rlast  = (slave_left_r[i_rid] == 9'd1);

  always_ff @(posedge i_clk) begin
    first_r        <= 1'b0;
    error_enable_r <= error_enable_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slave_live_r <= '0;
    end else begin
      if (r_beat) begin
        slave_addr_r[i_rid] <= slave_addr_r[i_rid] + 1'b1;
        slave_left_r[i_rid] <= slave_left_r[i_rid] - 1'b1;
        if (rlast) begin
          slave_live_r[i_rid] <= 1'b0;
        end
      end
      if (arvalid && i_arready) begin
        slave_live_r[arid] <= 1'b1;
        slave_addr_r[arid] <= araddr[ADDR_W-1:BEAT_SHIFT];
        slave_left_r[arid] <= 9'(arlen) + 9'd1;
      end
    end
  end

  // ==========================================================================
  // Requester model: two commands a port in flight
  // ==========================================================================

  logic    [RD_PORTS-1:0]                  head_valid_r;
  logic    [RD_PORTS-1:0][BEAT_ADDR_W-1:0] head_addr_r;
  logic    [RD_PORTS-1:0][    BEATS_W-1:0] head_left_r;
  logic    [RD_PORTS-1:0]                  next_valid_r;
  logic    [RD_PORTS-1:0][BEAT_ADDR_W-1:0] next_addr_r;
  logic    [RD_PORTS-1:0][    BEATS_W-1:0] next_beats_r;
  logic    [RD_PORTS-1:0]                  req_stall_r;
  rd_req_t [RD_PORTS-1:0]                  req_prev_r;
  logic    [RD_PORTS-1:0]                  taken;
  logic    [RD_PORTS-1:0]                  delivered;

  assign taken     = i_rd_req_valid & rd_req_ready;
  assign delivered = rd_rsp_valid & i_rd_rsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
      next_valid_r <= '0;
      req_stall_r  <= '0;
    end else begin
      req_stall_r <= i_rd_req_valid & ~rd_req_ready;
      for (int p = 0; p < RD_PORTS; p++) begin
        if (delivered[p]) begin
          head_addr_r[p] <= head_addr_r[p] + 1'b1;
          head_left_r[p] <= head_left_r[p] - 1'b1;
          if (head_left_r[p] == BEATS_W'(1)) begin
            head_valid_r[p] <= next_valid_r[p];
            head_addr_r[p]  <= next_addr_r[p];
            head_left_r[p]  <= next_beats_r[p];
            next_valid_r[p] <= 1'b0;
          end
        end
        if (taken[p]) begin
          if (!head_valid_r[p] || (delivered[p] && head_left_r[p] == BEATS_W'(1)
                                   && !next_valid_r[p])) begin
            head_valid_r[p] <= 1'b1;
            head_addr_r[p]  <= i_rd_req[p].addr[ADDR_W-1:BEAT_SHIFT];
            head_left_r[p]  <= i_rd_req[p].beats;
          end else begin
            next_valid_r[p] <= 1'b1;
            next_addr_r[p]  <= i_rd_req[p].addr[ADDR_W-1:BEAT_SHIFT];
            next_beats_r[p] <= i_rd_req[p].beats;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    req_prev_r <= i_rd_req;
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
          assume (!next_valid_r[p]);
        end
      end
      if (i_rvalid) begin
        assume (slave_live_r[i_rid]);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Nothing lost, duplicated or reordered per requester
  p_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_rsp_valid & ~head_valid_r) == '0);

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_port
    p_rsp_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !rd_rsp_valid[p] || rd_rsp[p].data == DATA_W'(head_addr_r[p]));

    p_rsp_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !rd_rsp_valid[p] || rd_rsp[p].last == (head_left_r[p] == BEATS_W'(1)));

    p_rsp_error :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !rd_rsp_valid[p] || rd_rsp[p].bus_error == beat_error(
        head_addr_r[p], error_enable_r
    ));

    p_rsp_ecc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !rd_rsp_valid[p] || !rd_rsp[p].ecc_error);
  end

  // An ID goes out on AR only when its previous burst has ended
  p_ar_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !arvalid || !slave_live_r[arid]);

  p_rready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rready);

  p_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !idle || (slave_live_r == '0 && head_valid_r == '0));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_two_ports_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      delivered[0] && rd_rsp[0].last && next_valid_r[1] && head_valid_r[1]);

  // One requester takes a beat while another holds its ready low
  c_independent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      delivered[0] && rd_rsp_valid[1] && !i_rd_rsp_ready[1]);

endmodule
