// ============================================================================
// pen_gls_reset_tb.sv : netlist leaves reset with known control outputs
// ============================================================================

`timescale 1ns / 1ps

module pen_gls_reset_tb;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 64;
  localparam time HALF_PERIOD = 6.25ns;

  logic         clk;
  logic         rst_n;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic [  3:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         rready;
  logic         irq;
  int           errors;

  // ==========================================================================
  // Netlist with idle peers
  // ==========================================================================

  pen_top u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (1'b0),
      .i_penable(1'b0),
      .i_pwrite (1'b0),
      .i_paddr  (12'd0),
      .i_pwdata (32'd0),
      .i_pstrb  (4'd0),
      .i_pprot  (3'd0),
      .o_prdata (prdata),
      .o_pready (pready),
      .o_pslverr(pslverr),
      .o_awid   (awid),
      .o_awaddr (awaddr),
      .o_awlen  (awlen),
      .o_awsize (awsize),
      .o_awburst(awburst),
      .o_awcache(awcache),
      .o_awprot (awprot),
      .o_awvalid(awvalid),
      .i_awready(1'b1),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .o_wlast  (wlast),
      .o_wvalid (wvalid),
      .i_wready (1'b1),
      .i_bid    (4'd0),
      .i_bresp  (2'd0),
      .i_bvalid (1'b0),
      .o_bready (bready),
      .o_arid   (arid),
      .o_araddr (araddr),
      .o_arlen  (arlen),
      .o_arsize (arsize),
      .o_arburst(arburst),
      .o_arcache(arcache),
      .o_arprot (arprot),
      .o_arvalid(arvalid),
      .i_arready(1'b1),
      .i_rid    (4'd0),
      .i_rdata  (128'd0),
      .i_rresp  (2'd0),
      .i_rlast  (1'b0),
      .i_rvalid (1'b0),
      .o_rready (rready),
      .o_irq    (irq)
  );

  // ==========================================================================
  // Clock, reset and checks
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  task automatic check_controls(input string phase, input int cycle);
    logic [7:0] controls;
    controls = {irq, awvalid, wvalid, arvalid, bready, rready, pready, pslverr};
    if ($isunknown(controls)) begin
      errors++;
      $display(
          "FAIL %s cycle %0d: irq %b awvalid %b wvalid %b arvalid %b bready %b rready %b pready %b pslverr %b",
          phase, cycle, irq, awvalid, wvalid, arvalid, bready, rready, pready, pslverr);
    end
  endtask

  // Every register starts unknown. Outputs are sampled just before each
  // rising edge, from the last reset cycle on. The SRAM models check their
  // pins from the end of reset only, because the enables come from
  // registers that are still unknown at the first clock edge.
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    $assertoff(0, u_dut);
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_controls("reset", RESET_CYCLES);
    $asserton(0, u_dut);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls("idle", cycle);
    end
    if (errors == 0) begin
      $display("PASS gls_reset: control outputs known from reset cycle %0d and for %0d idle cycles",
               RESET_CYCLES, IDLE_CYCLES);
    end else begin
      $error("gls_reset: %0d samples with unknown control outputs", errors);
    end
    $finish;
  end

endmodule
