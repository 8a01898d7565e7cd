// ============================================================================
// pen_sram_2p_model.sv : behaviour of a two-port SG13G2 SRAM macro
// ============================================================================

module pen_sram_2p_model #(
    parameter  int unsigned DEPTH     = 256,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 i_clk,
    input  logic                 i_a_men,
    input  logic                 i_a_wen,
    input  logic                 i_a_ren,
    input  logic [ADDR_BITS-1:0] i_a_addr,
    input  logic [    WIDTH-1:0] i_a_din,
    input  logic [    WIDTH-1:0] i_a_bm,
    input  logic                 i_b_men,
    input  logic                 i_b_wen,
    input  logic                 i_b_ren,
    input  logic [ADDR_BITS-1:0] i_b_addr,
    input  logic                 i_bist_en,
    input  logic                 i_dly,
    output logic [    WIDTH-1:0] o_b_dout
);

  logic             write;
  logic             read;
  logic [WIDTH-1:0] array_rdata;
  logic [WIDTH-1:0] dout_r;

  assign write = i_a_men && i_a_wen;
  assign read  = i_b_men && i_b_ren;

  pen_ram_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_array (
      .i_clk  (i_clk),
      .i_we   (write),
      .i_waddr(i_a_addr),
      .i_wdata(i_a_din),
      .i_raddr(i_b_addr),
      .o_rdata(array_rdata)
  );

  // The macro has no collision logic, so a read of the address being written
  // returns unknown data
  always @(posedge i_clk) begin
    if (read) begin
      dout_r <= (write && (i_a_addr == i_b_addr)) ? 'x : array_rdata;
    end
  end

  assign o_b_dout = dout_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The model supports port A as write port and port B as read port
  a_port_a_write_only :
  assert property (@(posedge i_clk) !(i_a_men && i_a_ren));

  a_port_b_read_only :
  assert property (@(posedge i_clk) !(i_b_men && i_b_wen));

  a_no_collision :
  assert property (@(posedge i_clk) !(write && read && (i_a_addr == i_b_addr)));

  a_bit_mask_full :
  assert property (@(posedge i_clk) write |-> (i_a_bm == '1));

  a_bist_off :
  assert property (@(posedge i_clk) !i_bist_en);

  a_delay_tied :
  assert property (@(posedge i_clk) i_dly);

endmodule
