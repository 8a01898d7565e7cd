// ============================================================================
// pen_secded_enc.sv : extended Hamming SEC-DED check bit encoder
// ============================================================================

module pen_secded_enc #(
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned CHECK_W = pen_pkg::secded_bits(WIDTH)
) (
    input  logic [  WIDTH-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;

  // ==========================================================================
  // Check bit masks
  // ==========================================================================

  // Data bit j takes the j-th Hamming position that is not a power of two
  // constant function of the masks, evaluated at elaboration
  // verilator coverage_off
  function automatic logic [HAMMING_W-1:0][WIDTH-1:0] hamming_masks();
    logic [HAMMING_W-1:0][WIDTH-1:0] masks;
    int unsigned position;
    masks    = '0;
    position = 3;
    for (int unsigned j = 0; j < WIDTH; j++) begin
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      for (int unsigned i = 0; i < HAMMING_W; i++) begin
        masks[i][j] = position[i];
      end
      position++;
    end
    return masks;
  endfunction
  // verilator coverage_on

  localparam logic [HAMMING_W-1:0][WIDTH-1:0] MASKS = hamming_masks();

  // ==========================================================================
  // Encode
  // ==========================================================================

  logic [HAMMING_W-1:0] hamming;

  for (genvar i = 0; i < HAMMING_W; i++) begin : g_hamming
    assign hamming[i] = ^(i_data & MASKS[i]);
  end

  assign o_check = {(^i_data) ^ (^hamming), hamming};

endmodule
