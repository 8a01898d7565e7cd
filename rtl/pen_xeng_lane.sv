// ============================================================================
// pen_xeng_lane.sv : symbol buffer bank with GF(2^8) MAC
// ============================================================================

module pen_xeng_lane
  import pen_pkg::*;
#(
    parameter int unsigned WORDS = SLOTS / LANES * STRIPE_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    // step issue (E0)
    input logic                     i_read,    // read word for a source or an old value
    input logic                     i_update,  // write the MAC result at E3
    input logic                     i_load,
    input logic [         GF_W-1:0] i_coef,
    input logic [$clog2(WORDS)-1:0] i_word,

    // read result and MAC source (E2)
    output logic [DATA_W-1:0] o_rd_data,
    output logic              o_rd_ce,
    output logic              o_rd_ue,
    input  logic [DATA_W-1:0] i_src_data
);

  localparam int unsigned WORD_W = $clog2(WORDS);

  // ==========================================================================
  // Bank RAM
  // ==========================================================================

  logic              wr_en_r;
  logic [WORD_W-1:0] wr_word_r;
  logic [DATA_W-1:0] wr_data_r;
  logic [DATA_W-1:0] ram_rdata;
  logic              ram_rvalid;
  logic              ram_ce;
  logic              ram_ue;

  pen_ecc_tp #(
      .DEPTH(WORDS),
      .WIDTH(DATA_W)
  ) u_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (wr_en_r),
      .i_waddr (wr_word_r),
      .i_wdata (wr_data_r),
      .i_re    (i_read),
      .i_raddr (i_word),
      .o_rvalid(ram_rvalid),
      .o_rdata (ram_rdata),
      .o_ce    (ram_ce),
      .o_ue    (ram_ue)
  );

  // ==========================================================================
  // Step pipeline E0 to E2
  // ==========================================================================

  logic              e1_read_r;
  logic              e1_update_r;
  logic              e1_load_r;
  logic [  GF_W-1:0] e1_coef_r;
  logic [WORD_W-1:0] e1_word_r;
  logic              e2_read_r;
  logic              e2_update_r;
  logic              e2_load_r;
  logic [  GF_W-1:0] e2_coef_r;
  logic [WORD_W-1:0] e2_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_read_r   <= 1'b0;
      e1_update_r <= 1'b0;
      e2_read_r   <= 1'b0;
      e2_update_r <= 1'b0;
    end else begin
      e1_read_r   <= i_read;
      e1_update_r <= i_update;
      e2_read_r   <= e1_read_r;
      e2_update_r <= e1_update_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e1_load_r <= i_load;
    e1_coef_r <= i_coef;
    e1_word_r <= i_word;
    e2_load_r <= e1_load_r;
    e2_coef_r <= e1_coef_r;
    e2_word_r <= e1_word_r;
  end

  // ==========================================================================
  // Write forwarding
  // ==========================================================================

  // The RAM answers with its contents at E0, so the writes of the two cycles
  // after the read and the one presented now are taken from this history.
  logic              hist1_en_r;
  logic [WORD_W-1:0] hist1_word_r;
  logic [DATA_W-1:0] hist1_data_r;
  logic              hist2_en_r;
  logic [WORD_W-1:0] hist2_word_r;
  logic [DATA_W-1:0] hist2_data_r;
  logic              forwarded;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist1_en_r <= 1'b0;
      hist2_en_r <= 1'b0;
    end else begin
      hist1_en_r <= wr_en_r;
      hist2_en_r <= hist1_en_r;
    end
  end

  always_ff @(posedge i_clk) begin
    hist1_word_r <= wr_word_r;
    hist1_data_r <= wr_data_r;
    hist2_word_r <= hist1_word_r;
    hist2_data_r <= hist1_data_r;
  end

  always_comb begin
    forwarded = 1'b1;
    if (wr_en_r && wr_word_r == e2_word_r) begin
      o_rd_data = wr_data_r;
    end else if (hist1_en_r && hist1_word_r == e2_word_r) begin
      o_rd_data = hist1_data_r;
    end else if (hist2_en_r && hist2_word_r == e2_word_r) begin
      o_rd_data = hist2_data_r;
    end else begin
      o_rd_data = ram_rdata;
      forwarded = 1'b0;
    end
  end

  assign o_rd_ce = e2_read_r && !forwarded && ram_ce;
  assign o_rd_ue = e2_read_r && !forwarded && ram_ue;

  // ==========================================================================
  // GF(2^8) multiply-accumulate
  // ==========================================================================

  function automatic logic [GF_W-1:0] gf_mul(input logic [GF_W-1:0] a, input logic [GF_W-1:0] b);
    logic [GF_W-1:0] product;
    logic [GF_W-1:0] shifted;
    product = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < GF_W; bit_index++) begin
      if (b[bit_index]) begin
        product = product ^ shifted;
      end
      shifted = {shifted[GF_W-2:0], 1'b0} ^ (shifted[GF_W-1] ? 8'h1D : 8'h00);
    end
    return product;
  endfunction

  logic [DATA_W-1:0] scaled;
  logic [DATA_W-1:0] mac_nxt;

  always_comb begin
    for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
      scaled[8*byte_index+:8] = gf_mul(i_src_data[8*byte_index+:8], e2_coef_r);
    end
    mac_nxt = e2_load_r ? scaled : scaled ^ o_rd_data;
  end

  // ==========================================================================
  // Write stage E3
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
    end else begin
      wr_en_r <= e2_update_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_word_r <= e2_word_r;
    wr_data_r <= mac_nxt;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_rvalid_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e2_read_r |-> ram_rvalid);

  a_accumulate_reads_old :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_update && !i_load |-> i_read);

endmodule
