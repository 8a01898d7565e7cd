// ============================================================================
// pen_edac_tb.sv : SEC-DED RAM wrappers under test
// ============================================================================

// Ports are padded to 64 data and 16 address bits so that the harness drives
// every wrapper alike
/* verilator lint_off UNUSEDSIGNAL */
module pen_edac_tb (
    input logic i_clk,
    input logic i_rst_n,

    // single-port wrappers
    input  logic [ 2:0] i_sp_req,
    input  logic [ 2:0] i_sp_we,
    input  logic [15:0] i_sp_addr  [3],
    input  logic [63:0] i_sp_wdata [3],
    output logic [ 2:0] o_sp_rvalid,
    output logic [63:0] o_sp_rdata [3],
    output logic [ 2:0] o_sp_ce,
    output logic [ 2:0] o_sp_ue,

    // two-port wrappers
    input  logic [ 1:0] i_tp_we,
    input  logic [15:0] i_tp_waddr [2],
    input  logic [63:0] i_tp_wdata [2],
    input  logic [ 1:0] i_tp_re,
    input  logic [15:0] i_tp_raddr [2],
    output logic [ 1:0] o_tp_rvalid,
    output logic [63:0] o_tp_rdata [2],
    output logic [ 1:0] o_tp_ce,
    output logic [ 1:0] o_tp_ue
);

  localparam int unsigned SP_DEPTH[3] = '{64, 16384, 600};
  localparam int unsigned SP_WIDTH[3] = '{40, 16, 64};
  localparam int unsigned TP_DEPTH[2] = '{32, 2040};
  localparam int unsigned TP_WIDTH[2] = '{56, 32};

  for (genvar i = 0; i < 3; i++) begin : g_sp
    localparam int unsigned ABITS = $clog2(SP_DEPTH[i]);
    logic [SP_WIDTH[i]-1:0] rdata;

    pen_ecc_sp #(
        .DEPTH(SP_DEPTH[i]),
        .WIDTH(SP_WIDTH[i])
    ) u_ecc (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_req   (i_sp_req[i]),
        .i_we    (i_sp_we[i]),
        .i_addr  (i_sp_addr[i][ABITS-1:0]),
        .i_wdata (i_sp_wdata[i][SP_WIDTH[i]-1:0]),
        .o_rvalid(o_sp_rvalid[i]),
        .o_rdata (rdata),
        .o_ce    (o_sp_ce[i]),
        .o_ue    (o_sp_ue[i])
    );

    assign o_sp_rdata[i] = 64'(rdata);
  end

  for (genvar i = 0; i < 2; i++) begin : g_tp
    localparam int unsigned ABITS = $clog2(TP_DEPTH[i]);
    logic [TP_WIDTH[i]-1:0] rdata;

    pen_ecc_tp #(
        .DEPTH(TP_DEPTH[i]),
        .WIDTH(TP_WIDTH[i])
    ) u_ecc (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_we    (i_tp_we[i]),
        .i_waddr (i_tp_waddr[i][ABITS-1:0]),
        .i_wdata (i_tp_wdata[i][TP_WIDTH[i]-1:0]),
        .i_re    (i_tp_re[i]),
        .i_raddr (i_tp_raddr[i][ABITS-1:0]),
        .o_rvalid(o_tp_rvalid[i]),
        .o_rdata (rdata),
        .o_ce    (o_tp_ce[i]),
        .o_ue    (o_tp_ue[i])
    );

    assign o_tp_rdata[i] = 64'(rdata);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
