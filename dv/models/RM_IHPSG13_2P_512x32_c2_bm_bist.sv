// ============================================================================
// RM_IHPSG13_2P_512x32_c2_bm_bist.sv : simulation model of the SRAM macro
// ============================================================================

// BIST and unused macro pins are inputs the model does not read
/* verilator lint_off UNUSEDSIGNAL */
module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 8:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 8:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  // Port A is never read
  assign A_DOUT = 'x;

  pen_sram_2p_model #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_core (
      .i_clk    (A_CLK),
      .i_a_men  (A_MEN),
      .i_a_wen  (A_WEN),
      .i_a_ren  (A_REN),
      .i_a_addr (A_ADDR),
      .i_a_din  (A_DIN),
      .i_a_bm   (A_BM),
      .i_b_men  (B_MEN),
      .i_b_wen  (B_WEN),
      .i_b_ren  (B_REN),
      .i_b_addr (B_ADDR),
      .i_bist_en(A_BIST_EN || B_BIST_EN),
      .i_dly    (A_DLY && B_DLY),
      .o_b_dout (B_DOUT)
  );

endmodule
/* verilator lint_on UNUSEDSIGNAL */
