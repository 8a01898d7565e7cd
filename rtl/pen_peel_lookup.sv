// ============================================================================
// pen_peel_lookup.sv : column list lookups and their check edges
// ============================================================================

module pen_peel_lookup
  import pen_pkg::*;
  import pen_peel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_stop,

    // lists to read: erased variables of the build, resolved and inactive ones
    input  logic              i_intake_valid,
    input  logic [ IDX_W-1:0] i_intake_var,
    input  logic              i_peel_valid,
    input  rec_t              i_peel,
    input  logic              i_inact_valid,
    input  logic [ IDX_W-1:0] i_inact_var,
    input  logic [PROF_W-1:0] i_slot,
    output logic              o_load_ok,
    output logic              o_peel_pop,

    // column lookups
    output logic    o_col_req_valid,
    output lk_req_t o_col_req,
    input  logic    i_col_req_ready,
    input  logic    i_col_rsp_valid,
    input  lk_rsp_t i_col_rsp,
    output logic    o_col_rsp_ready,

    // edges to the check state
    output logic      o_edge_valid,
    output chk_edge_t o_edge,
    input  logic      i_edge_ready,

    output logic o_busy,
    output logic o_ecc_err
);

  localparam int unsigned TAG_DEPTH = 4;
  localparam int unsigned TAG_CNT_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned TAG_BITS = $bits(lk_tag_t);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                    col_req_valid_r;
  logic                    col_req_valid_nxt;
  lk_req_t                 col_req_r;
  lk_req_t                 col_req_nxt;
  logic                    col_load_ok;
  logic                    col_load;
  logic                    lk_pop;
  lk_tag_t                 tag_in;
  logic                    tag_valid;
  lk_tag_t                 tag_head;
  logic    [TAG_CNT_W-1:0] tag_free;
  logic                    tag_pop;
  logic                    col_pivot;
  logic                    col_take;

  // ==========================================================================
  // Requests
  // ==========================================================================


  assign col_load_ok = (!col_req_valid_r || i_col_req_ready) && (tag_free != '0) && !i_stop;
  assign lk_pop      = i_peel_valid && col_load_ok;
  assign col_load    = i_intake_valid || lk_pop || i_inact_valid;

  always_comb begin
    col_req_valid_nxt = col_req_valid_r;
    col_req_nxt       = col_req_r;
    tag_in            = '0;
    if (lk_pop) begin
      tag_in.var_index = i_peel.var_index;
      tag_in.skip_chk  = i_peel.chk_index;
      tag_in.peel      = 1'b1;
      tag_in.resolve   = 1'b1;
    end else if (i_inact_valid) begin
      tag_in.var_index = i_inact_var;
      tag_in.peel      = 1'b1;
    end else begin
      tag_in.var_index = i_intake_var;
    end
    if (col_load) begin
      col_req_valid_nxt = 1'b1;
      col_req_nxt       = '{slot: i_slot, index: tag_in.var_index};
    end else if (i_col_req_ready) begin
      col_req_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_req_valid_r <= 1'b0;
    end else begin
      col_req_valid_r <= col_req_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    col_req_r <= col_req_nxt;
  end

  assign o_col_req_valid = col_req_valid_r && i_rst_n;
  assign o_col_req       = col_req_r;

  pen_fifo #(
      .WIDTH(TAG_BITS),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (col_load),
      .i_data (tag_in),
      .i_pop  (tag_pop),
      .o_valid(tag_valid),
      .o_data (tag_head),
      .o_empty(),
      .o_full (),
      .o_free (tag_free)
  );

  // ==========================================================================
  // Responses
  // ==========================================================================

  // The entry of the resolving check is taken without an edge, so that check
  // keeps its count of one and marks itself as a pivot at no cost in the
  // check pipeline. Empty lists, flagged entries and everything after an
  // error are taken at once too.
  assign col_pivot = tag_head.resolve && !i_col_rsp.empty && (i_col_rsp.index == tag_head.skip_chk);
  assign col_take = i_stop || i_col_rsp.empty || i_col_rsp.ecc_error || col_pivot;

  assign o_edge_valid = i_col_rsp_valid && !col_take;
  assign o_edge = '{
          op: (tag_head.peel ? CHK_OP_DEC : CHK_OP_INC),
          chk_index: i_col_rsp.index,
          var_index: tag_head.var_index
      };

  assign o_col_rsp_ready = (col_take || i_edge_ready) && i_rst_n;
  assign tag_pop = i_col_rsp_valid && o_col_rsp_ready && (i_col_rsp.last || i_col_rsp.empty);

  assign o_load_ok = col_load_ok;
  assign o_peel_pop = lk_pop;
  assign o_busy = col_req_valid_r || tag_valid;
  assign o_ecc_err = i_col_rsp_valid && o_col_rsp_ready && i_col_rsp.ecc_error;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_col_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_req_valid && !i_col_req_ready |=> o_col_req_valid && $stable(
      o_col_req
  ));

  a_col_rsp_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_rsp_valid |-> tag_valid);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_intake_valid, lk_pop, i_inact_valid}
  ));

endmodule
