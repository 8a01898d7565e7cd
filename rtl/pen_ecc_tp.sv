// ============================================================================
// pen_ecc_tp.sv : two-port RAM with SEC-DED protection
// ============================================================================

module pen_ecc_tp #(
    parameter  int unsigned DEPTH     = 256,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_waddr,
    input  logic [    WIDTH-1:0] i_wdata,
    input  logic                 i_re,
    input  logic [ADDR_BITS-1:0] i_raddr,
    output logic                 o_rvalid,
    output logic [    WIDTH-1:0] o_rdata,
    output logic                 o_ce,
    output logic                 o_ue
);

  localparam int unsigned CHECK_W = pen_pkg::secded_bits(WIDTH);
  localparam int unsigned CODE_W = WIDTH + CHECK_W;

  logic [CHECK_W-1:0] wcheck;
  logic [ CODE_W-1:0] ram_rdata;
  logic               read_r;
  logic               rvalid_r;
  logic [ CODE_W-1:0] code_r;
  logic               ce;
  logic               ue;

  // ==========================================================================
  // Encode and store
  // ==========================================================================

  pen_secded_enc #(
      .WIDTH(WIDTH)
  ) u_enc (
      .i_data (i_wdata),
      .o_check(wcheck)
  );

  pen_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata({wcheck, i_wdata}),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(ram_rdata)
  );

  // ==========================================================================
  // Read pipeline
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r   <= 1'b0;
      rvalid_r <= 1'b0;
    end else begin
      read_r   <= i_re;
      rvalid_r <= read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      code_r <= ram_rdata;
    end
  end

  pen_secded_dec #(
      .WIDTH(WIDTH)
  ) u_dec (
      .i_data (code_r[WIDTH-1:0]),
      .i_check(code_r[CODE_W-1:WIDTH]),
      .o_data (o_rdata),
      .o_ce   (ce),
      .o_ue   (ue)
  );

  assign o_rvalid = rvalid_r;
  assign o_ce     = rvalid_r && ce;
  assign o_ue     = rvalid_r && ue;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_rvalid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re |=> ##1 o_rvalid);

  a_rvalid_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rvalid |-> $past(i_re, 2));

  a_ce_ue_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ce && o_ue));

endmodule
