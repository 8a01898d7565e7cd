// ============================================================================
// pen_peel_chk.sv : check state RAM with read-modify-write pipeline
// ============================================================================

module pen_peel_chk
  import pen_pkg::*;
  import pen_peel_pkg::*;
#(
    parameter int unsigned CHKS = CHK_MAX
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // clear and initial ripple scan
    input  logic             i_clr_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Reduced builds address fewer words than an index can name.
    input  logic [IDX_W-1:0] i_clr_index,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             i_scan_valid,
    input  logic             i_scan_read,
    input  logic [IDX_W-1:0] i_scan_index,
    output logic             o_scan_ready,

    // check words read by the leftover pass
    output logic                   o_read_valid,
    output logic       [IDX_W-1:0] o_read_index,
    output chk_state_t             o_read_state,

    // edges
    input  logic      i_edge_valid,
    input  chk_edge_t i_edge,
    output logic      o_edge_ready,

    // checks that reach a count of one, with their last variable
    input  logic i_push_room,
    output logic o_push_valid,
    output rec_t o_push,

    output logic o_busy,
    output logic o_ce,
    output logic o_ue
);

  localparam int unsigned RAM_AW = $clog2(CHKS);
  localparam int unsigned STATE_W = $bits(chk_state_t);

  // RAM port
  logic                     ram_req;
  logic                     ram_we;
  logic       [ RAM_AW-1:0] ram_addr;
  chk_state_t               ram_wdata;
  logic                     ram_rvalid;
  logic       [STATE_W-1:0] ram_rdata;
  logic                     ram_ce;
  logic                     ram_ue;

  // read pipeline
  logic                     rd_issue;
  chk_edge_t                rd_op;
  logic                     s1_valid_r;
  chk_edge_t                s1_op_r;
  logic                     s2_valid_r;
  chk_edge_t                s2_op_r;

  // write-back and forwarding
  chk_state_t               cur_state;
  chk_state_t               new_state;
  logic                     wr_en_nxt;
  logic                     wr_en_r;
  logic       [  IDX_W-1:0] wr_index_r;
  chk_state_t               wr_state_r;
  logic                     fw_valid_r;

  // ripple pushes
  logic                     push_valid_nxt;
  logic                     push_valid_r;
  rec_t                     push_r;

  // ==========================================================================
  // Issue
  // ==========================================================================

  // A read-modify-write read is never issued in the cycle after a read or in
  // a write-back cycle. Reads are then two cycles apart and a read misses at
  // most the write of the op just before it, which the forwarding covers.
  assign o_edge_ready = !i_clr_valid && !i_scan_valid && !s1_valid_r && !wr_en_r && i_push_room;
  assign o_scan_ready = !i_clr_valid && !wr_en_r && i_push_room;

  always_comb begin
    rd_issue = 1'b0;
    rd_op    = '0;
    if (i_scan_valid && o_scan_ready) begin
      rd_issue        = 1'b1;
      rd_op.op        = i_scan_read ? CHK_OP_READ : CHK_OP_SCAN;
      rd_op.chk_index = i_scan_index;
    end else if (i_edge_valid && o_edge_ready) begin
      rd_issue = 1'b1;
      rd_op    = i_edge;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= rd_issue;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_op_r <= rd_op;
    s2_op_r <= s1_op_r;
  end

  // ==========================================================================
  // RAM
  // ==========================================================================

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (i_clr_valid) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = RAM_AW'(i_clr_index);
    end else if (wr_en_r) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = RAM_AW'(wr_index_r);
      ram_wdata = wr_state_r;
    end else if (rd_issue) begin
      ram_req  = 1'b1;
      ram_addr = RAM_AW'(rd_op.chk_index);
    end
  end

  pen_ecc_sp #(
      .WIDTH(STATE_W),
      .DEPTH(CHKS)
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

  // ==========================================================================
  // Modify
  // ==========================================================================

  always_comb begin
    if (fw_valid_r && (wr_index_r == s2_op_r.chk_index)) begin
      cur_state = wr_state_r;
    end else begin
      cur_state = chk_state_t'(ram_rdata);
    end
  end

  always_comb begin
    new_state      = cur_state;
    wr_en_nxt      = 1'b0;
    push_valid_nxt = 1'b0;
    if (s2_valid_r) begin
      unique case (s2_op_r.op)
        CHK_OP_INC: begin
          new_state.count   = cur_state.count + 1'b1;
          new_state.sum     = cur_state.sum ^ s2_op_r.var_index;
          new_state.touched = 1'b1;
          wr_en_nxt         = 1'b1;
        end
        CHK_OP_DEC: begin
          new_state.count = cur_state.count - 1'b1;
          new_state.sum   = cur_state.sum ^ s2_op_r.var_index;
          wr_en_nxt       = 1'b1;
          push_valid_nxt  = (cur_state.count == CNT_W'(2));
        end
        CHK_OP_SCAN: begin
          push_valid_nxt = (cur_state.count == CNT_W'(1));
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Write-back and results
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r    <= 1'b0;
      fw_valid_r <= 1'b0;
    end else begin
      wr_en_r      <= wr_en_nxt;
      fw_valid_r   <= !i_flush && (fw_valid_r || wr_en_nxt);
      push_valid_r <= push_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_en_nxt) begin
      wr_index_r <= s2_op_r.chk_index;
      wr_state_r <= new_state;
    end
    push_r <= '{var_index: new_state.sum, chk_index: s2_op_r.chk_index};
  end

  assign o_read_valid = s2_valid_r && (s2_op_r.op == CHK_OP_READ);
  assign o_read_index = s2_op_r.chk_index;
  assign o_read_state = cur_state;

  assign o_push_valid = push_valid_r;
  assign o_push       = push_r;
  assign o_busy       = s1_valid_r || s2_valid_r || wr_en_r || push_valid_r;
  assign o_ce         = ram_rvalid && ram_ce;
  assign o_ue         = ram_rvalid && ram_ue;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_read_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> ram_rvalid);

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clr_valid |-> !wr_en_r && !s1_valid_r && !s2_valid_r);

  a_no_write_over_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en_r |-> !rd_issue);

  a_rmw_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_issue && rd_op.op != CHK_OP_SCAN && rd_op.op != CHK_OP_READ |=> !rd_issue);

  a_build_only_inc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_op_r.op == CHK_OP_INC |-> !push_valid_nxt);

  a_dec_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && !ram_ue && s2_op_r.op == CHK_OP_DEC |-> cur_state.count != '0);

  // A check at one holds only the variable in its XOR field, so a decrement
  // for any other variable would reach a resolving check.
  a_dec_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && !ram_ue && s2_op_r.op == CHK_OP_DEC && cur_state.count == CNT_W'(1)
    |-> cur_state.sum == s2_op_r.var_index);

  // The leftover pass runs once every erased variable is resolved or inactive
  a_left_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read_valid && !ram_ue |-> cur_state.count <= CNT_W'(1));

endmodule
