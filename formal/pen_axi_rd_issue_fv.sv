// ============================================================================
// pen_axi_rd_issue_fv.sv : proof harness of the AXI read issue stage
// ============================================================================

module pen_axi_rd_issue_fv
  import pen_pkg::*;
#(
    localparam int unsigned PORT_W     = $clog2(RD_PORTS),
    localparam int unsigned LEN_W      = $clog2(RD_BURST_MAX) + 1,
    localparam int unsigned BEAT_SHIFT = $clog2(STRB_W)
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

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ==========================================================================
  // Unit, with the checker of pen_axi_rd_issue_bind.sv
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
  // Environment: the checker's neighbour rules
  // ==========================================================================

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      for (int p = 0; p < RD_PORTS; p++) begin
        if (u_dut.u_rd_issue_sva.req_stall_r[p]) begin
          assume (i_rd_req_valid[p] && i_rd_req[p] == u_dut.u_rd_issue_sva.req_prev_r[p]);
        end
        if (i_rd_req_valid[p]) begin
          assume (i_rd_req[p].beats != '0 && i_rd_req[p].beats <= BEATS_W'(4097));
          assume (i_rd_req[p].addr[BEAT_SHIFT-1:0] == '0);
        end
      end
      if (i_free_valid) begin
        assume (u_dut.u_rd_issue_sva.issued_r[i_free_id]);
        assume (i_free_port == u_dut.u_rd_issue_sva.owner_r[i_free_id]);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_page_split :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_valid && !alloc_last && alloc_beats < LEN_W'(RD_BURST_MAX));

  c_all_ids :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.u_rd_issue_sva.issued_r == '1);

  c_side_cap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.held_r[RDP_DESC] == 3'(RD_SIDE_IDS) && u_dut.held_r[RDP_LOAD] == 3'(RD_SIDE_IDS));

  c_state_cap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.held_r[RDP_STATE] == 3'(RD_SIDE_IDS) && u_dut.held_r[RDP_DATA] != '0);

endmodule
