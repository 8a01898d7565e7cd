// ============================================================================
// pen_xeng_crc128.sv : CRC-32 advance over one 16-byte beat
// ============================================================================

module pen_xeng_crc128
  import pen_pkg::*;
(
    input  logic [      31:0] i_crc,
    input  logic [DATA_W-1:0] i_data,
    output logic [      31:0] o_crc
);

  localparam logic [31:0] POLY = 32'h00A0_0805;

  // Bytes in address order, each most significant bit first. The loop
  // unrolls into one XOR network per output bit.
  always_comb begin
    logic [31:0] crc;
    logic        feedback;
    crc = i_crc;
    for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        feedback = crc[31] ^ i_data[8*byte_index+bit_index];
        crc      = {crc[30:0], 1'b0} ^ (feedback ? POLY : 32'h0);
      end
    end
    o_crc = crc;
  end

endmodule
