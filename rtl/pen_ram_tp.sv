// ============================================================================
// pen_ram_tp.sv : two-port RAM mapped to SRAM macros or flops
// ============================================================================

module pen_ram_tp #(
    parameter  int unsigned DEPTH     = 256,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_waddr,
    input  logic [    WIDTH-1:0] i_wdata,
    input  logic                 i_re,
    input  logic [ADDR_BITS-1:0] i_raddr,
    output logic [    WIDTH-1:0] o_rdata
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  localparam int unsigned FLOP_BITS_MAX = 4096;

  localparam int unsigned M64X32 = 0;
  localparam int unsigned M256X32 = 1;
  localparam int unsigned M512X32 = 2;
  localparam int unsigned M1024X32 = 3;
  localparam int unsigned MACRO_KINDS = M1024X32 + 1;

  // Each instance is charged 0.1 mm2 for its halo, straps and pin access
  localparam int unsigned INSTANCE_COST = 100_000;

  // constant functions of the macro choice, evaluated at elaboration
  // verilator coverage_off
  function automatic int unsigned macro_depth(input int unsigned kind);
    case (kind)
      M64X32:  return 64;
      M256X32: return 256;
      M512X32: return 512;
      default: return 1024;
    endcase
  endfunction

  // Area in square micrometres, from the macro datasheets
  function automatic int unsigned macro_area(input int unsigned kind);
    case (kind)
      M64X32:  return 52_621;
      M256X32: return 96_267;
      M512X32: return 150_650;
      default: return 264_167;
    endcase
  endfunction

  localparam int unsigned MACRO_WIDTH = 32;

  function automatic longint unsigned macro_cost(input int unsigned kind);
    int unsigned rows;
    int unsigned cols;
    rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    cols = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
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
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_raddr(i_raddr),
        .o_rdata(array_rdata)
    );

    always_ff @(posedge i_clk) begin
      if (i_re) begin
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
    // Write buffer
    // ========================================================================

    // The macros do not resolve a read and a write of one address in the
    // same cycle. Writes are therefore held for one cycle, so that a read of
    // the word written in its own cycle still finds the old word in the
    // array, and a read of the buffered word is served from the buffer with
    // the macro read suppressed.
    logic                 wbuf_valid_r;
    logic [ADDR_BITS-1:0] wbuf_addr_r;
    logic [    WIDTH-1:0] wbuf_data_r;
    logic                 forward;
    logic                 forward_r;
    logic [    WIDTH-1:0] forward_data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wbuf_valid_r <= 1'b0;
      end else begin
        wbuf_valid_r <= i_we;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        wbuf_addr_r <= i_waddr;
        wbuf_data_r <= i_wdata;
      end
    end

    assign forward = wbuf_valid_r && (wbuf_addr_r == i_raddr);

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        forward_r      <= forward;
        forward_data_r <= wbuf_data_r;
      end
    end

    // ========================================================================
    // Macro tiles
    // ========================================================================

    logic [     MACRO_ABITS-1:0]                       macro_waddr;
    logic [     MACRO_ABITS-1:0]                       macro_raddr;
    logic [        ROW_BITS-1:0]                       wrow_sel;
    logic [        ROW_BITS-1:0]                       rrow_sel;
    logic [        ROW_BITS-1:0]                       rrow_sel_r;
    logic [COLS*MACRO_WIDTH-1:0]                       macro_wdata;
    logic [       ROW_SLOTS-1:0][COLS*MACRO_WIDTH-1:0] macro_rdata;

    if (ROWS > 1) begin : g_rows
      assign macro_waddr = wbuf_addr_r[MACRO_ABITS-1:0];
      assign macro_raddr = i_raddr[MACRO_ABITS-1:0];
      assign wrow_sel    = wbuf_addr_r[ADDR_BITS-1:MACRO_ABITS];
      assign rrow_sel    = i_raddr[ADDR_BITS-1:MACRO_ABITS];
    end else begin : g_row
      assign macro_waddr = MACRO_ABITS'(wbuf_addr_r);
      assign macro_raddr = MACRO_ABITS'(i_raddr);
      assign wrow_sel    = '0;
      assign rrow_sel    = '0;
    end

    assign macro_wdata = (COLS * MACRO_WIDTH)'(wbuf_data_r);

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_sel_r <= rrow_sel;
      end
    end

    assign o_rdata = forward_r ? forward_data_r : macro_rdata[rrow_sel_r][WIDTH-1:0];

    // Rows past the end are never selected by an address in range
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_no_row
      assign macro_rdata[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_tile_row
      logic write_enable;
      logic read_enable;
      assign write_enable = wbuf_valid_r && (wrow_sel == ROW_BITS'(row));
      assign read_enable  = i_re && !forward && (rrow_sel == ROW_BITS'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_tile
        logic [MACRO_WIDTH-1:0] din;
        logic [MACRO_WIDTH-1:0] dout;
        // Port A only writes, so its data output is not read
        /* verilator lint_off UNUSEDSIGNAL */
        logic [MACRO_WIDTH-1:0] write_dout;
        /* verilator lint_on UNUSEDSIGNAL */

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

        // Port A only writes and port B only reads
        case (MACRO)
          M64X32: begin : g_m
            RM_IHPSG13_2P_64x32_c2 u_macro (
                .A_CLK (i_clk),
                .A_MEN (write_enable),
                .A_WEN (1'b1),
                .A_REN (1'b0),
                .A_ADDR(macro_waddr),
                .A_DIN (din),
                .A_DLY (1'b1),
                .A_DOUT(write_dout),
                .B_CLK (i_clk),
                .B_MEN (read_enable),
                .B_WEN (1'b0),
                .B_REN (1'b1),
                .B_ADDR(macro_raddr),
                .B_DIN ('0),
                .B_DLY (1'b1),
                .B_DOUT(dout)
            );
          end
          M256X32: begin : g_m
            RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
                .A_CLK      (i_clk),
                .A_MEN      (write_enable),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (macro_waddr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (write_dout),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (i_clk),
                .B_MEN      (read_enable),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (macro_raddr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          M512X32: begin : g_m
            RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
                .A_CLK      (i_clk),
                .A_MEN      (write_enable),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (macro_waddr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (write_dout),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (i_clk),
                .B_MEN      (read_enable),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (macro_raddr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          default:
          begin : g_m
            RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
                .A_CLK      (i_clk),
                .A_MEN      (write_enable),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (macro_waddr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (write_dout),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (i_clk),
                .B_MEN      (read_enable),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (macro_raddr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
        endcase
      end
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_waddr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> (32'(i_waddr) < DEPTH));

  a_raddr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re |-> (32'(i_raddr) < DEPTH));

endmodule
