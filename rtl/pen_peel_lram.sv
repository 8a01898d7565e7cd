// ============================================================================
// pen_peel_lram.sv : check label RAM with ordered read-modify-write
// ============================================================================

module pen_peel_lram
  import pen_pkg::*;
  import pen_peel_pkg::*;
#(
    parameter int unsigned SEGS = SEG_MAX
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // clear of one word a cycle
    input logic             i_clr_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Reduced builds address fewer words than an index can name.
    input logic [IDX_W-1:0] i_clr_index,
    // verilator lint_on UNUSEDSIGNAL

    // reads and updates, applied in order
    input  logic     i_op_valid,
    input  lram_op_t i_op,
    output logic     o_op_ready,

    // read results, three cycles after the read
    output logic               o_rd_valid,
    output logic [LABEL_W-1:0] o_rd_value,

    output logic o_busy,
    output logic o_ce,
    output logic o_ue
);

  localparam int unsigned RAM_AW = $clog2(SEGS);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // RAM port
  logic                   ram_req;
  logic                   ram_we;
  logic     [ RAM_AW-1:0] ram_addr;
  logic     [LABEL_W-1:0] ram_wdata;
  logic                   ram_rvalid;
  logic     [LABEL_W-1:0] ram_rdata;
  logic                   ram_ce;
  logic                   ram_ue;

  // pipeline
  logic                   issue;
  logic                   s1_valid_r;
  lram_op_t               s1_op_r;
  logic                   s2_valid_r;
  lram_op_t               s2_op_r;

  // write-back and forwarding
  logic     [LABEL_W-1:0] cur_value;
  logic                   fw_hit;
  logic                   wr_en_r;
  logic     [  IDX_W-1:0] wr_index_r;
  logic     [LABEL_W-1:0] wr_value_r;
  logic                   fw_valid_r;
  logic                   rd_valid_r;
  logic     [LABEL_W-1:0] rd_value_r;

  // ==========================================================================
  // Issue
  // ==========================================================================

  // An update reads and writes the port, so two updates are never issued in
  // consecutive cycles and nothing is issued in a write-back cycle. A read
  // then misses at most the one write still in flight, which the forwarding
  // entry holds. A plain read may follow an update at once.
  assign o_op_ready = !i_clr_valid && !wr_en_r && i_rst_n
                      && !(s1_valid_r && (s1_op_r.kind == LR_UPDATE) && (i_op.kind == LR_UPDATE));
  assign issue = i_op_valid && o_op_ready;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = RAM_AW'(i_op.index);
    ram_wdata = '0;
    if (i_clr_valid) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = RAM_AW'(i_clr_index);
    end else if (wr_en_r) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = RAM_AW'(wr_index_r);
      ram_wdata = wr_value_r;
    end else if (issue) begin
      ram_req = 1'b1;
    end
  end

  pen_ecc_sp #(
      .WIDTH(LABEL_W),
      .DEPTH(SEGS)
  ) u_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (ram_req),
      .i_we    (ram_we),
      .i_addr  (ram_addr),
      .i_wdata (ram_wdata),
      .o_rvalid(ram_rvalid),
      .o_rdata (ram_rdata),
      .o_ce    (ram_ce),
      .o_ue    (ram_ue)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_op_r <= i_op;
    s2_op_r <= s1_op_r;
  end

  // ==========================================================================
  // Modify and write back
  // ==========================================================================

  assign fw_hit = fw_valid_r && (wr_index_r == s2_op_r.index);
  assign cur_value = fw_hit ? wr_value_r : ram_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r    <= 1'b0;
      fw_valid_r <= 1'b0;
      rd_valid_r <= 1'b0;
    end else begin
      wr_en_r    <= s2_valid_r && (s2_op_r.kind == LR_UPDATE);
      fw_valid_r <= !i_flush && (fw_valid_r || (s2_valid_r && (s2_op_r.kind == LR_UPDATE)));
      rd_valid_r <= s2_valid_r && (s2_op_r.kind == LR_READ);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r && (s2_op_r.kind == LR_UPDATE)) begin
      wr_index_r <= s2_op_r.index;
      wr_value_r <= cur_value ^ s2_op_r.value;
    end
    rd_value_r <= cur_value;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_rd_valid = rd_valid_r;
  assign o_rd_value = rd_value_r;
  assign o_busy = s1_valid_r || s2_valid_r || wr_en_r || rd_valid_r;
  assign o_ce = ram_rvalid && ram_ce;
  assign o_ue = ram_rvalid && ram_ue;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_read_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> ram_rvalid);

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clr_valid |-> !s1_valid_r && !s2_valid_r && !wr_en_r);

  a_no_write_over_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !wr_en_r && !i_clr_valid);

  a_update_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && i_op.kind == LR_UPDATE |=> !(issue && i_op.kind == LR_UPDATE));

  a_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> 32'(i_op.index) < SEGS);

endmodule
