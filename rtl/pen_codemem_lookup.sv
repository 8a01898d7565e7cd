// ============================================================================
// pen_codemem_lookup.sv : list lookup port of the profile memory
// ============================================================================

module pen_codemem_lookup
  import pen_pkg::*;
#(
    parameter bit ROW_ORDER = 1'b0
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input prof_info_t [PROFILES-1:0] i_prof,

    // requests and list entries
    input  logic    i_req_valid,
    input  lk_req_t i_req,
    output logic    o_req_ready,
    output logic    o_rsp_valid,
    output lk_rsp_t o_rsp,
    input  logic    i_rsp_ready,

    // pointer RAM, shared
    output logic              o_ptr_req,
    output logic [ PTR_W-1:0] o_ptr_addr,
    input  logic              i_ptr_gnt,
    input  logic              i_ptr_rvalid,
    input  logic [EOFS_W-1:0] i_ptr_rdata,
    input  logic              i_ptr_ue,

    // edge RAM, always granted
    output logic              o_edge_req,
    output logic [EDGE_W-1:0] o_edge_addr,
    input  logic              i_edge_rvalid,
    // List entries use the low IDX_W bits of an edge word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [EDGE_W-1:0] i_edge_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_edge_ue,

    // uncorrectable word found in a slot
    output logic              o_bad_slot_valid,
    output logic [PROF_W-1:0] o_bad_slot
);

  localparam int unsigned LISTS = 4;
  localparam int unsigned OUTS = 4;
  localparam int unsigned LIST_PTR = $clog2(LISTS);
  localparam int unsigned OUT_PTR = $clog2(OUTS);

  typedef struct packed {
    logic [PROF_W-1:0] slot;
    logic [EDGE_W-1:0] addr;
    logic [EOFS_W-1:0] count;
    logic              ecc_error;
  } list_t;

  typedef struct packed {
    logic              read;
    logic              last;
    logic              empty;
    logic              ecc_error;
    logic [PROF_W-1:0] slot;
  } token_t;

  // ==========================================================================
  // Pointer reads
  // ==========================================================================

  logic              stage_valid_r;
  logic              stage_second_r;
  logic [ PTR_W-1:0] stage_addr_r;
  logic [PROF_W-1:0] stage_slot_r;
  logic              accept;
  logic              issue;
  logic [LIST_PTR:0] lists_pending_r;
  logic              list_pop;
  logic [ PTR_W-1:0] list_base;

  // Each request holds a list queue entry from acceptance to its pop
  assign o_req_ready = (!stage_valid_r || (stage_second_r && i_ptr_gnt)) &&
      (lists_pending_r < (LIST_PTR + 1)'(LISTS));
  assign accept = i_req_valid && o_req_ready;
  assign issue = stage_valid_r && i_ptr_gnt;

  // List bases and their sums with the index, one a slot
  logic [PROFILES-1:0][PTR_W-1:0] slot_base;
  logic [PROFILES-1:0][PTR_W-1:0] slot_addr;

  // The row list bases follow the profile table one cycle late. The shape of
  // a slot is written when its load starts the body, and the slot takes no
  // lookup before that load completes.
  if (ROW_ORDER) begin : g_row_base
    logic [PROFILES-1:0][PTR_W-1:0] row_base_r;

    always_ff @(posedge i_clk) begin
      for (int unsigned slot = 0; slot < PROFILES; slot++) begin
        row_base_r[slot] <= i_prof[slot].ptr_base + PTR_W'(i_prof[slot].n) + PTR_W'(1);
      end
    end

    assign slot_base = row_base_r;
  end else begin : g_col_base
    for (genvar slot = 0; slot < PROFILES; slot++) begin : g_slot
      assign slot_base[slot] = i_prof[slot].ptr_base;
    end
  end

  // The index is added to the base of every slot, and the slot selects the
  // sum, which keeps the slot select of the request out of the carry chain
  for (genvar slot = 0; slot < PROFILES; slot++) begin : g_slot_addr
    assign slot_addr[slot] = slot_base[slot] + PTR_W'(i_req.index);
  end

  assign list_base = slot_base[i_req.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r   <= 1'b0;
      stage_second_r  <= 1'b0;
      lists_pending_r <= '0;
    end else begin
      if (accept) begin
        stage_valid_r  <= 1'b1;
        stage_second_r <= 1'b0;
      end else if (issue && stage_second_r) begin
        stage_valid_r <= 1'b0;
      end else if (issue) begin
        stage_second_r <= 1'b1;
      end
      lists_pending_r <= lists_pending_r + (LIST_PTR + 1)'(accept) - (LIST_PTR + 1)'(list_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      stage_addr_r <= slot_addr[i_req.slot];
      stage_slot_r <= i_req.slot;
    end
  end

  assign o_ptr_req  = stage_valid_r;
  assign o_ptr_addr = stage_addr_r + PTR_W'(stage_second_r);

  // ==========================================================================
  // Pointer returns
  // ==========================================================================

  logic [       1:0]             read_valid_r;
  logic [       1:0]             read_second_r;
  logic [       1:0][PROF_W-1:0] read_slot_r;
  logic [EOFS_W-1:0]             start_r;
  logic                          start_ue_r;
  logic                          pair_valid_r;
  logic [EOFS_W-1:0]             pair_start_r;
  logic [EOFS_W-1:0]             pair_end_r;
  logic                          pair_ecc_r;
  logic [PROF_W-1:0]             pair_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
      pair_valid_r <= 1'b0;
    end else begin
      read_valid_r <= {read_valid_r[0], issue};
      pair_valid_r <= read_valid_r[1] && read_second_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    read_second_r <= {read_second_r[0], stage_second_r};
    read_slot_r   <= {read_slot_r[0], stage_slot_r};
    if (read_valid_r[1] && !read_second_r[1]) begin
      start_r    <= i_ptr_rdata;
      start_ue_r <= i_ptr_ue;
    end
    if (read_valid_r[1] && read_second_r[1]) begin
      pair_start_r <= start_r;
      pair_end_r   <= i_ptr_rdata;
      pair_ecc_r   <= start_ue_r || i_ptr_ue;
      pair_slot_r  <= read_slot_r[1];
    end
  end

  // ==========================================================================
  // List queue
  // ==========================================================================

  list_t [   LISTS-1:0] list_mem_r;
  logic  [LIST_PTR-1:0] list_wr_r;
  logic  [LIST_PTR-1:0] list_rd_r;
  logic  [  LIST_PTR:0] list_count_r;
  list_t                list_in;

  // A decreasing pair can only come from a corrupted word, and reads as empty
  assign list_in.slot      = pair_slot_r;
  assign list_in.addr      = i_prof[pair_slot_r].edge_base + pair_start_r[EDGE_W-1:0];
  assign list_in.count     = (pair_end_r > pair_start_r) ? pair_end_r - pair_start_r : '0;
  assign list_in.ecc_error = pair_ecc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_wr_r    <= '0;
      list_rd_r    <= '0;
      list_count_r <= '0;
    end else begin
      list_wr_r    <= list_wr_r + LIST_PTR'(pair_valid_r);
      list_rd_r    <= list_rd_r + LIST_PTR'(list_pop);
      list_count_r <= list_count_r + (LIST_PTR + 1)'(pair_valid_r) - (LIST_PTR + 1)'(list_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_valid_r) begin
      list_mem_r[list_wr_r] <= list_in;
    end
  end

  // ==========================================================================
  // List walk
  // ==========================================================================

  logic               cur_valid_r;
  list_t              cur_r;
  logic               emit;
  token_t             token;
  logic   [OUT_PTR:0] out_count_r;
  logic   [      1:0] token_valid_r;
  token_t [      1:0] token_r;
  logic   [OUT_PTR:0] out_reserved;
  logic               out_push;
  logic               out_pop;

  assign out_reserved = out_count_r + (OUT_PTR + 1)'(token_valid_r[0]) +
      (OUT_PTR + 1)'(token_valid_r[1]);
  assign emit = cur_valid_r && (out_reserved < (OUT_PTR + 1)'(OUTS));

  always_comb begin
    token.read      = !cur_r.ecc_error && (cur_r.count != '0);
    token.last      = cur_r.ecc_error || (cur_r.count <= EOFS_W'(1));
    token.empty     = !cur_r.ecc_error && (cur_r.count == '0);
    token.ecc_error = cur_r.ecc_error;
    token.slot      = cur_r.slot;
  end

  assign list_pop = (list_count_r != '0) && (!cur_valid_r || (emit && token.last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (list_pop) begin
      cur_valid_r <= 1'b1;
    end else if (emit && token.last) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (list_pop) begin
      cur_r <= list_mem_r[list_rd_r];
    end else if (emit) begin
      cur_r.addr  <= cur_r.addr + EDGE_W'(1);
      cur_r.count <= cur_r.count - EOFS_W'(1);
    end
  end

  assign o_edge_req  = emit && token.read;
  assign o_edge_addr = cur_r.addr;

  // ==========================================================================
  // Entry returns and output queue
  // ==========================================================================

  lk_rsp_t [   OUTS-1:0] out_mem_r;
  logic    [OUT_PTR-1:0] out_wr_r;
  logic    [OUT_PTR-1:0] out_rd_r;
  lk_rsp_t               out_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_valid_r <= '0;
    end else begin
      token_valid_r <= {token_valid_r[0], emit};
    end
  end

  always_ff @(posedge i_clk) begin
    token_r <= {token_r[0], token};
  end

  assign out_push         = token_valid_r[1];
  assign out_in.index     = token_r[1].read ? i_edge_rdata[IDX_W-1:0] : '0;
  assign out_in.last      = token_r[1].last;
  assign out_in.empty     = token_r[1].empty;
  assign out_in.ecc_error = token_r[1].ecc_error || (token_r[1].read && i_edge_ue);

  assign o_bad_slot_valid = out_push && out_in.ecc_error;
  assign o_bad_slot       = token_r[1].slot;

  assign o_rsp_valid      = (out_count_r != '0);
  assign o_rsp            = out_mem_r[out_rd_r];
  assign out_pop          = o_rsp_valid && i_rsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_wr_r    <= '0;
      out_rd_r    <= '0;
      out_count_r <= '0;
    end else begin
      out_wr_r    <= out_wr_r + OUT_PTR'(out_push);
      out_rd_r    <= out_rd_r + OUT_PTR'(out_pop);
      out_count_r <= out_count_r + (OUT_PTR + 1)'(out_push) - (OUT_PTR + 1)'(out_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_push) begin
      out_mem_r[out_wr_r] <= out_in;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));

  a_ptr_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ptr_rvalid == read_valid_r[1]);

  a_edge_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_edge_rvalid == (token_valid_r[1] && token_r[1].read));

  a_list_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_valid_r |-> (list_count_r < (LIST_PTR + 1)'(LISTS)));

  if (ROW_ORDER) begin : g_row_base_check
    a_row_base_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        accept |-> (list_base ==
        i_prof[i_req.slot].ptr_base + PTR_W'(i_prof[i_req.slot].n) + PTR_W'(1)));
  end

  a_stage_addr_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (slot_addr[i_req.slot] == list_base + PTR_W'(i_req.index)));

  a_out_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_push |-> (out_count_r < (OUT_PTR + 1)'(OUTS)) || out_pop);

endmodule
