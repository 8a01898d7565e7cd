// ============================================================================
// pen_sram_1p_model.sv : behaviour of a single-port SG13G2 SRAM macro
// ============================================================================

module pen_sram_1p_model #(
    parameter  int unsigned DEPTH     = 1024,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 i_clk,
    input  logic                 i_men,
    input  logic                 i_wen,
    input  logic                 i_ren,
    input  logic [ADDR_BITS-1:0] i_addr,
    input  logic [    WIDTH-1:0] i_din,
    input  logic [    WIDTH-1:0] i_bm,
    input  logic                 i_bist_en,
    input  logic                 i_dly,
    output logic [    WIDTH-1:0] o_dout
);

  logic [WIDTH-1:0] array_rdata;
  logic [WIDTH-1:0] dout_r;

  pen_ram_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_array (
      .i_clk  (i_clk),
      .i_we   (i_men && i_wen),
      .i_waddr(i_addr),
      .i_wdata(i_din),
      .i_raddr(i_addr),
      .o_rdata(array_rdata)
  );

  // Read, or write-through of the new word; the output holds otherwise
  always @(posedge i_clk) begin
    if (i_men && i_ren) begin
      dout_r <= i_wen ? i_din : array_rdata;
    end
  end

  assign o_dout = dout_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The model writes whole words in functional mode only
  a_bit_mask_full :
  assert property (@(posedge i_clk) (i_men && i_wen) |-> (i_bm == '1));

  a_bist_off :
  assert property (@(posedge i_clk) !i_bist_en);

  a_delay_tied :
  assert property (@(posedge i_clk) i_dly);

endmodule
