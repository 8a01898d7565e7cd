// ============================================================================
// pen_peel_var.sv : variable state RAM and resolution pipeline
// ============================================================================

module pen_peel_var
  import pen_pkg::*;
  import pen_peel_pkg::*;
#(
    parameter int unsigned SEGS = SEG_MAX
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // intake writes
    input logic                i_init_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Reduced builds address fewer words than an index can name.
    input logic    [IDX_W-1:0] i_init_index,
    // verilator lint_on UNUSEDSIGNAL
    input vstate_t             i_init_state,

    // popped ripple entries
    input  logic           i_res_valid,
    input  rec_t           i_res,
    output logic           o_res_ready,
    input  logic           i_room,
    input  logic           i_zero_vec,
    output logic           o_new_valid,
    output rec_t           o_new,
    output logic [REC_W:0] o_rec_len,

    // record cut back to its first entries
    input logic           i_cut_valid,
    input logic [REC_W:0] i_cut_len,

    // data-phase reads
    input  logic                i_ext_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Reduced builds address fewer words than an index can name.
    input  logic    [IDX_W-1:0] i_ext_index,
    // verilator lint_on UNUSEDSIGNAL
    output logic                o_ext_rsp_valid,
    output vstate_t             o_ext_rsp,
    output logic                o_ext_rsp_ecc,

    output logic o_busy,
    output logic o_ce,
    output logic o_ue,
    output logic o_err
);

  localparam int unsigned RAM_AW = $clog2(SEGS);
  localparam int unsigned STATE_W = $bits(vstate_t);

  // RAM port
  logic                  ram_req;
  logic                  ram_we;
  logic    [ RAM_AW-1:0] ram_addr;
  vstate_t               ram_wdata;
  logic                  ram_rvalid;
  logic    [STATE_W-1:0] ram_rdata;
  logic                  ram_ce;
  logic                  ram_ue;

  // read pipeline
  logic                  rd_issue;
  logic                  s1_valid_r;
  logic                  s1_ext_r;
  rec_t                  s1_res_r;
  logic                  s2_valid_r;
  logic                  s2_ext_r;
  rec_t                  s2_res_r;

  // write-back and forwarding
  vstate_t               cur_state;
  logic                  resolve;
  vstate_t               res_state;
  logic                  wr_en_r;
  logic    [  IDX_W-1:0] wr_index_r;
  vstate_t               wr_state_r;
  logic                  fw_valid_r;
  logic                  new_valid_r;
  rec_t                  new_r;
  logic    [    REC_W:0] rec_len_r;

  // ==========================================================================
  // Issue
  // ==========================================================================

  // Same spacing rule as the check pipeline: one read every two cycles and
  // none in a write-back cycle, so a single forwarding entry is enough.
  assign o_res_ready = !i_init_valid && !i_ext_valid && !s1_valid_r && !wr_en_r && i_room;
  assign rd_issue    = i_res_valid && o_res_ready;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (i_init_valid) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = RAM_AW'(i_init_index);
      ram_wdata = i_init_state;
    end else if (i_ext_valid) begin
      ram_req  = 1'b1;
      ram_addr = RAM_AW'(i_ext_index);
    end else if (wr_en_r) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = RAM_AW'(wr_index_r);
      ram_wdata = wr_state_r;
    end else if (rd_issue) begin
      ram_req  = 1'b1;
      ram_addr = RAM_AW'(i_res.var_index);
    end
  end

  pen_ecc_sp #(
      .WIDTH(STATE_W),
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
      s1_ext_r   <= 1'b0;
      s2_valid_r <= 1'b0;
      s2_ext_r   <= 1'b0;
    end else begin
      s1_valid_r <= rd_issue;
      s1_ext_r   <= i_ext_valid && !i_init_valid;
      s2_valid_r <= s1_valid_r;
      s2_ext_r   <= s1_ext_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_res_r <= i_res;
    s2_res_r <= s1_res_r;
  end

  // ==========================================================================
  // Resolve
  // ==========================================================================

  // A popped entry whose variable is already resolved or inactive is a stale check. This
  // also covers a variable queued by two checks before the edges of its first
  // resolution arrive. The entry is dropped and its check stays a leftover.
  always_comb begin
    if (fw_valid_r && (wr_index_r == s2_res_r.var_index)) begin
      cur_state = wr_state_r;
    end else begin
      cur_state = vstate_t'(ram_rdata);
    end
  end

  assign resolve = s2_valid_r && !cur_state.resolved && !cur_state.inactive;

  always_comb begin
    res_state           = cur_state;
    res_state.resolved  = 1'b1;
    res_state.zero_vec  = i_zero_vec;
    res_state.rec_index = rec_len_r[REC_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r     <= 1'b0;
      fw_valid_r  <= 1'b0;
      new_valid_r <= 1'b0;
      rec_len_r   <= '0;
    end else begin
      wr_en_r <= resolve;
      fw_valid_r  <= !i_flush && (resolve || (fw_valid_r
                     && !(i_init_valid && (i_init_index == wr_index_r))));
      new_valid_r <= resolve;
      if (i_flush) begin
        rec_len_r <= '0;
      end else if (i_cut_valid) begin
        rec_len_r <= i_cut_len;
      end else if (resolve) begin
        rec_len_r <= rec_len_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (resolve) begin
      wr_index_r <= s2_res_r.var_index;
      wr_state_r <= res_state;
      new_r      <= s2_res_r;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_new_valid     = new_valid_r;
  assign o_new           = new_r;
  assign o_rec_len       = rec_len_r;
  assign o_ext_rsp_valid = s2_ext_r && i_rst_n;
  assign o_ext_rsp       = vstate_t'(ram_rdata);
  assign o_ext_rsp_ecc   = s2_ext_r && ram_ue;
  assign o_busy          = s1_valid_r || s2_valid_r || wr_en_r || new_valid_r;
  assign o_ce            = ram_rvalid && ram_ce;
  assign o_ue            = ram_rvalid && ram_ue;
  assign o_err           = s2_valid_r && ram_ue;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_read_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s2_valid_r || s2_ext_r) |-> ram_rvalid);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_init_valid && i_ext_valid));

  a_rmw_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |=> !rd_issue);

  a_no_write_over_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en_r |-> !i_init_valid && !i_ext_valid);

  a_new_from_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_valid_r |-> $past(s2_valid_r));

  a_cut_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cut_valid |-> !o_busy);

  a_resolve_erased :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r && !ram_ue |-> cur_state.erased);

endmodule
