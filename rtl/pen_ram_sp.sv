// ============================================================================
// pen_ram_sp.sv : single-port RAM mapped to SRAM macros or flops
// ============================================================================

module pen_ram_sp #(
    parameter  int unsigned DEPTH     = 1024,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_req,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_addr,
    input  logic [    WIDTH-1:0] i_wdata,
    output logic [    WIDTH-1:0] o_rdata
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  localparam int unsigned FLOP_BITS_MAX = 4096;

  localparam int unsigned M64X64 = 0;
  localparam int unsigned M256X64 = 1;
  localparam int unsigned M512X32 = 2;
  localparam int unsigned M1024X32 = 3;
  localparam int unsigned M2048X64 = 4;
  localparam int unsigned M4096X16 = 5;
  localparam int unsigned M8192X32 = 6;
  localparam int unsigned MACRO_KINDS = M8192X32 + 1;

  // Each instance is charged 0.1 mm2 for its halo, straps and pin access, so
  // that a wide array does not split into dozens of narrow macros
  localparam int unsigned INSTANCE_COST = 100_000;

  // constant functions of the macro choice, evaluated at elaboration
  // verilator coverage_off
  function automatic int unsigned macro_depth(input int unsigned kind);
    case (kind)
      M64X64:   return 64;
      M256X64:  return 256;
      M512X32:  return 512;
      M1024X32: return 1024;
      M2048X64: return 2048;
      M4096X16: return 4096;
      default:  return 8192;
    endcase
  endfunction

  function automatic int unsigned macro_width(input int unsigned kind);
    case (kind)
      M64X64:   return 64;
      M256X64:  return 64;
      M512X32:  return 32;
      M1024X32: return 32;
      M2048X64: return 64;
      M4096X16: return 16;
      default:  return 32;
    endcase
  endfunction

  // Area in square micrometres, from the macro datasheets
  function automatic int unsigned macro_area(input int unsigned kind);
    case (kind)
      M64X64:   return 50_489;
      M256X64:  return 93_181;
      M512X32:  return 79_720;
      M1024X32: return 140_183;
      M2048X64: return 491_634;
      M4096X16: return 257_609;
      default:  return 939_915;
    endcase
  endfunction

  function automatic longint unsigned macro_cost(input int unsigned kind);
    int unsigned rows;
    int unsigned cols;
    rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    cols = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
    return 64'(rows) * 64'(cols) * 64'(macro_area(kind) + INSTANCE_COST);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < MACRO_KINDS; kind++) begin
      if (macro_cost(kind) < macro_cost(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction
  // verilator coverage_on

  localparam bit USE_FLOPS = (DEPTH * WIDTH <= FLOP_BITS_MAX);
  localparam int unsigned MACRO = best_macro();
  localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
  localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
  localparam int unsigned MACRO_ABITS = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_SLOTS = 1 << ROW_BITS;

`ifndef SYNTHESIS
  // testbench access to the RAM arrays, never synthesized
  // verilator coverage_off
  import "DPI-C" context function void pen_ram_logical(
    input string path,
    input int    depth,
    input int    width
  );

  import "DPI-C" context function void pen_ram_tile(
    input string path,
    input int    row_offset,
    input int    bit_offset,
    input int    depth,
    input int    width
  );

  initial pen_ram_logical($sformatf("%m"), int'(DEPTH), int'(WIDTH));
  // verilator coverage_on
`endif

  if (USE_FLOPS) begin : g_flop

    // ========================================================================
    // Flop array
    // ========================================================================

    logic [WIDTH-1:0] array_rdata;
    logic [WIDTH-1:0] rdata_r;

    pen_ram_array #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_array (
        .i_clk  (i_clk),
        .i_we   (i_req && i_we),
        .i_waddr(i_addr),
        .i_wdata(i_wdata),
        .i_raddr(i_addr),
        .o_rdata(array_rdata)
    );

    always_ff @(posedge i_clk) begin
      if (i_req && !i_we) begin
        rdata_r <= array_rdata;
      end
    end

    assign o_rdata = rdata_r;

`ifndef SYNTHESIS
    // testbench access to the RAM arrays, never synthesized
    // verilator coverage_off
    initial pen_ram_tile($sformatf("%m"), 0, 0, int'(DEPTH), int'(WIDTH));
    // verilator coverage_on
`endif

  end else begin : g_macro

    // ========================================================================
    // Macro tiles
    // ========================================================================

    logic [     MACRO_ABITS-1:0]                       macro_addr;
    logic [        ROW_BITS-1:0]                       row_sel;
    logic [        ROW_BITS-1:0]                       row_sel_r;
    logic [COLS*MACRO_WIDTH-1:0]                       macro_wdata;
    logic [       ROW_SLOTS-1:0][COLS*MACRO_WIDTH-1:0] macro_rdata;

    if (ROWS > 1) begin : g_rows
      assign macro_addr = i_addr[MACRO_ABITS-1:0];
      assign row_sel    = i_addr[ADDR_BITS-1:MACRO_ABITS];
    end else begin : g_row
      assign macro_addr = MACRO_ABITS'(i_addr);
      assign row_sel    = '0;
    end

    assign macro_wdata = (COLS * MACRO_WIDTH)'(i_wdata);

    always_ff @(posedge i_clk) begin
      if (i_req && !i_we) begin
        row_sel_r <= row_sel;
      end
    end

    assign o_rdata = macro_rdata[row_sel_r][WIDTH-1:0];

    // Rows past the end are never selected by an address in range
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_no_row
      assign macro_rdata[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_tile_row
      logic enable;
      assign enable = i_req && (row_sel == ROW_BITS'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_tile
        logic [MACRO_WIDTH-1:0] din;
        logic [MACRO_WIDTH-1:0] dout;

        assign din = macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign macro_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = dout;

`ifndef SYNTHESIS
        // testbench access to the RAM arrays, never synthesized
        // verilator coverage_off
        initial
          pen_ram_tile($sformatf("%m"), row * int'(MACRO_DEPTH), col * int'(MACRO_WIDTH),
                       int'(MACRO_DEPTH), int'(MACRO_WIDTH));
        // verilator coverage_on
`endif

        // Write-through is never used, so REN is the complement of WEN
        case (MACRO)
          M64X64: begin : g_m
            RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
                .A_CLK      (i_clk),
                .A_MEN      (enable),
                .A_WEN      (i_we),
                .A_REN      (!i_we),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          M256X64: begin : g_m
            RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
                .A_CLK      (i_clk),
                .A_MEN      (enable),
                .A_WEN      (i_we),
                .A_REN      (!i_we),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          M512X32: begin : g_m
            RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
                .A_CLK      (i_clk),
                .A_MEN      (enable),
                .A_WEN      (i_we),
                .A_REN      (!i_we),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          M1024X32: begin : g_m
            RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
                .A_CLK      (i_clk),
                .A_MEN      (enable),
                .A_WEN      (i_we),
                .A_REN      (!i_we),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          M2048X64: begin : g_m
            RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
                .A_CLK      (i_clk),
                .A_MEN      (enable),
                .A_WEN      (i_we),
                .A_REN      (!i_we),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          M4096X16: begin : g_m
            RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
                .A_CLK      (i_clk),
                .A_MEN      (enable),
                .A_WEN      (i_we),
                .A_REN      (!i_we),
                .A_ADDR     (macro_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          default:
          begin : g_m
            RM_IHPSG13_1P_8192x32_c4 u_macro (
                .A_CLK (i_clk),
                .A_MEN (enable),
                .A_WEN (i_we),
                .A_REN (!i_we),
                .A_ADDR(macro_addr),
                .A_DIN (din),
                .A_DLY (1'b1),
                .A_DOUT(dout)
            );
          end
        endcase
      end
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req |-> (32'(i_addr) < DEPTH));

endmodule
