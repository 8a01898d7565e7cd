// ============================================================================
// pen_ram_array.sv : storage array of the RAM wrappers and models
// ============================================================================

module pen_ram_array #(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_waddr,
    input  logic [    WIDTH-1:0] i_wdata,
    input  logic [ADDR_BITS-1:0] i_raddr,
    output logic [    WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Plain always, because the testbench's fill and bit flips also write the
  // array and always_ff allows no second writer
  always @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  assign o_rdata = mem_r[i_raddr];

`ifndef SYNTHESIS
  // testbench access to the RAM arrays, never synthesized
  // verilator coverage_off
  // ==========================================================================
  // Bit-flip access for the testbench
  // ==========================================================================

  import "DPI-C" context function void pen_ram_store_register(
    input string path,
    input int    depth,
    input int    width
  );

  export "DPI-C" function pen_ram_store_flip;
  export "DPI-C" function pen_ram_store_peek;

  function automatic void pen_ram_store_flip(input int word, input int bit_index);
    mem_r[word][bit_index] = !mem_r[word][bit_index];
  endfunction

  function automatic int pen_ram_store_peek(input int word, input int bit_index);
    return int'(mem_r[word][bit_index]);
  endfunction

  initial begin
    for (int word = 0; word < int'(DEPTH); word++) begin
      for (int base = 0; base < int'(WIDTH); base += 32) begin
        automatic logic [31:0] fill = $urandom;
        for (int i = 0; i < 32 && base + i < int'(WIDTH); i++) begin
          mem_r[word][base+i] = fill[i];
        end
      end
    end
    pen_ram_store_register($sformatf("%m"), int'(DEPTH), int'(WIDTH));
  end
  // verilator coverage_on
`endif

endmodule
