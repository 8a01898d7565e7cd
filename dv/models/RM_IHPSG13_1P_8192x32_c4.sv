// ============================================================================
// RM_IHPSG13_1P_8192x32_c4.sv : simulation model of the SRAM macro
// ============================================================================

// BIST and unused macro pins are inputs the model does not read
/* verilator lint_off UNUSEDSIGNAL */
module RM_IHPSG13_1P_8192x32_c4 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [12:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT
);

  pen_sram_1p_model #(
      .DEPTH(8192),
      .WIDTH(32)
  ) u_core (
      .i_clk    (A_CLK),
      .i_men    (A_MEN),
      .i_wen    (A_WEN),
      .i_ren    (A_REN),
      .i_addr   (A_ADDR),
      .i_din    (A_DIN),
      .i_bm     ('1),
      .i_bist_en(1'b0),
      .i_dly    (A_DLY),
      .o_dout   (A_DOUT)
  );

endmodule
/* verilator lint_on UNUSEDSIGNAL */
