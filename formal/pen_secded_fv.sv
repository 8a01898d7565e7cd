// ============================================================================
// pen_secded_fv.sv : SEC-DED encoder and decoder round trip
// ============================================================================

module pen_secded_fv #(
    parameter  int unsigned WIDTH   = 16,
    localparam int unsigned CHECK_W = pen_pkg::secded_bits(WIDTH),
    localparam int unsigned CODE_W  = WIDTH + CHECK_W,
    localparam int unsigned POS_W   = $clog2(CODE_W)
) (
    input logic [WIDTH-1:0] i_data,
    input logic [      1:0] i_errors,
    input logic [POS_W-1:0] i_first,
    input logic [POS_W-1:0] i_second
);

  logic [CHECK_W-1:0] check;
  logic [ CODE_W-1:0] codeword;
  logic [ CODE_W-1:0] flips;
  logic [ CODE_W-1:0] received;
  logic [  WIDTH-1:0] decoded;
  logic               ce;
  logic               ue;

  // ==========================================================================
  // Encode, corrupt, decode
  // ==========================================================================

  pen_secded_enc #(
      .WIDTH(WIDTH)
  ) u_enc (
      .i_data (i_data),
      .o_check(check)
  );

  assign codeword = {check, i_data};

  always_comb begin
    flips = '0;
    if (i_errors != 2'd0) begin
      flips[i_first] = 1'b1;
    end
    if (i_errors == 2'd2) begin
      flips[i_second] = 1'b1;
    end
  end

  assign received = codeword ^ flips;

  pen_secded_dec #(
      .WIDTH(WIDTH)
  ) u_dec (
      .i_data (received[WIDTH-1:0]),
      .i_check(received[CODE_W-1:WIDTH]),
      .o_data (decoded),
      .o_ce   (ce),
      .o_ue   (ue)
  );

  // ==========================================================================
  // Error patterns
  // ==========================================================================

  always_comb begin
    assume (i_errors <= 2'd2);
    assume (i_first < POS_W'(CODE_W));
    assume (i_second < POS_W'(CODE_W));
    assume (i_errors != 2'd2 || i_first != i_second);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (i_errors == 2'd0) begin
      p_clean_data : assert (decoded == i_data);
      p_clean_flags : assert (!ce && !ue);
    end
    if (i_errors == 2'd1) begin
      p_single_data : assert (decoded == i_data);
      p_single_flags : assert (ce && !ue);
    end
    if (i_errors == 2'd2) begin
      p_double_flags : assert (ue && !ce);
    end
  end

endmodule
