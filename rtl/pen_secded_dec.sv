// ============================================================================
// pen_secded_dec.sv : extended Hamming SEC-DED decoder and corrector
// ============================================================================

module pen_secded_dec #(
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned CHECK_W = pen_pkg::secded_bits(WIDTH)
) (
    input  logic [  WIDTH-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_ce,
    output logic               o_ue
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;

  // ==========================================================================
  // Hamming positions of the data bits
  // ==========================================================================

  // constant functions of the masks, evaluated at elaboration
  // verilator coverage_off
  function automatic logic [WIDTH-1:0][HAMMING_W-1:0] data_positions();
    logic [WIDTH-1:0][HAMMING_W-1:0] positions;
    int unsigned position;
    position = 3;
    for (int unsigned j = 0; j < WIDTH; j++) begin
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      positions[j] = HAMMING_W'(position);
      position++;
    end
    return positions;
  endfunction

  function automatic logic [HAMMING_W-1:0][WIDTH-1:0] hamming_masks();
    logic [HAMMING_W-1:0][WIDTH-1:0] masks;
    logic [WIDTH-1:0][HAMMING_W-1:0] positions;
    positions = data_positions();
    for (int unsigned i = 0; i < HAMMING_W; i++) begin
      for (int unsigned j = 0; j < WIDTH; j++) begin
        masks[i][j] = positions[j][i];
      end
    end
    return masks;
  endfunction
  // verilator coverage_on

  localparam logic [WIDTH-1:0][HAMMING_W-1:0] POSITIONS = data_positions();
  localparam logic [HAMMING_W-1:0][WIDTH-1:0] MASKS = hamming_masks();
  localparam int unsigned CODE_POSITIONS = WIDTH + HAMMING_W;

  // ==========================================================================
  // Syndrome
  // ==========================================================================

  logic [HAMMING_W-1:0] syndrome;
  logic                 parity_error;
  logic                 syndrome_zero;
  logic                 syndrome_in_range;

  for (genvar i = 0; i < HAMMING_W; i++) begin : g_syndrome
    assign syndrome[i] = i_check[i] ^ (^(i_data & MASKS[i]));
  end

  assign parity_error      = (^i_data) ^ (^i_check);
  assign syndrome_zero     = (syndrome == '0);
  assign syndrome_in_range = ({1'b0, syndrome} <= (HAMMING_W + 1)'(CODE_POSITIONS));

  // ==========================================================================
  // Correct
  // ==========================================================================

  // A syndrome that names no bit of a shortened code is an odd multiple error
  for (genvar j = 0; j < WIDTH; j++) begin : g_correct
    assign o_data[j] = i_data[j] ^ (parity_error && (syndrome == POSITIONS[j]));
  end

  assign o_ce = parity_error && syndrome_in_range;
  assign o_ue = (!parity_error && !syndrome_zero) || (parity_error && !syndrome_in_range);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The decoder has no clock, so its checks are deferred immediate assertions
  always_comb begin
    a_flags_exclusive : assert final (!(o_ce && o_ue));
    a_clean_word :
    assert final (!syndrome_zero || parity_error || (!o_ce && !o_ue && o_data == i_data));
  end

endmodule
