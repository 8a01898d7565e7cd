// ============================================================================
// pen_peel_chk.sv : banked check state with read-modify-write pipeline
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

    // clear of one word in every bank, and initial ripple scan
    input  logic                i_clr_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Reduced builds address fewer words than an index can name.
    input  logic    [IDX_W-1:0] i_clr_index,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                i_scan_valid,
    input  chk_op_e             i_scan_op,
    input  logic    [IDX_W-1:0] i_scan_index,
    output logic                o_scan_ready,

    // pivot source checks of a CHECK phase, written without a read
    input logic             i_mark_valid,
    input logic [IDX_W-1:0] i_mark_index,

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

  localparam int unsigned BANK_DEPTH = (CHKS + CHK_BANKS - 1) / CHK_BANKS;
  localparam int unsigned RAM_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int unsigned STATE_W = $bits(chk_state_t);

  localparam int unsigned EDGE_DEPTH = 4;
  localparam int unsigned EDGE_CNT_W = $clog2(EDGE_DEPTH + 1);

  typedef logic [CHK_BANK_W-1:0] bank_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // RAM ports, one a bank
  logic       [CHK_BANKS-1:0]                 ram_req;
  logic       [CHK_BANKS-1:0]                 ram_we;
  logic       [CHK_BANKS-1:0][    RAM_AW-1:0] ram_addr;
  chk_state_t [CHK_BANKS-1:0]                 ram_wdata;
  logic       [CHK_BANKS-1:0]                 ram_rvalid;
  logic       [CHK_BANKS-1:0][   STATE_W-1:0] ram_rdata;
  logic       [CHK_BANKS-1:0]                 ram_ce;
  logic       [CHK_BANKS-1:0]                 ram_ue;

  // edge queues, one a bank
  bank_t                                      edge_bank;
  logic       [CHK_BANKS-1:0]                 edge_push;
  logic       [CHK_BANKS-1:0]                 edge_valid;
  chk_edge_t  [CHK_BANKS-1:0]                 edge_head;
  logic       [CHK_BANKS-1:0][EDGE_CNT_W-1:0] edge_free;
  logic       [CHK_BANKS-1:0]                 edge_pop;
  logic       [CHK_BANKS-1:0]                 edge_cand;
  logic                                       edge_any;
  bank_t                                      edge_pick;
  logic                                       edge_direct;

  // read pipeline, shared by the banks
  logic                                       rd_issue;
  chk_edge_t                                  rd_op;
  bank_t                                      rd_bank;
  logic       [CHK_BANKS-1:0]                 bank_free;
  logic                                       s1_valid_r;
  chk_edge_t                                  s1_op_r;
  bank_t                                      s1_bank;
  logic                                       s2_valid_r;
  chk_edge_t                                  s2_op_r;
  bank_t                                      s2_bank;

  // write-back and forwarding, one entry a bank
  chk_state_t                                 cur_state;
  chk_state_t                                 new_state;
  logic                                       wr_en_nxt;
  logic       [CHK_BANKS-1:0]                 wr_en_r;
  logic       [CHK_BANKS-1:0][     IDX_W-1:0] wr_index_r;
  chk_state_t [CHK_BANKS-1:0]                 wr_state_r;
  logic       [CHK_BANKS-1:0]                 fw_valid_r;
  logic                                       fw_hit;

  // ripple pushes
  logic                                       push_valid_nxt;
  logic                                       push_valid_r;
  rec_t                                       push_r;

  // pivot source marks
  chk_state_t                                 mark_state;
  bank_t                                      mark_bank;

  // ==========================================================================
  // Edge queues
  // ==========================================================================

  // Checks are banked by their low index bits, and every bank has its own
  // queue of edges, so an edge waiting for a busy bank does not hold back
  // edges to the other bank. Edges to one check stay in order, and edges to
  // different checks commute.
  assign edge_bank = bank_t'(i_edge.chk_index);
  assign o_edge_ready = !i_clr_valid && !i_scan_valid && (edge_free[edge_bank] != '0);

  for (genvar b = 0; b < CHK_BANKS; b++) begin : g_edge

    assign edge_push[b] = i_edge_valid && o_edge_ready && !edge_direct && (edge_bank == bank_t'(b));

    pen_fifo #(
        .WIDTH($bits(chk_edge_t)),
        .DEPTH(EDGE_DEPTH)
    ) u_edge_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_push (edge_push[b]),
        .i_data (i_edge),
        .i_pop  (edge_pop[b]),
        .o_valid(edge_valid[b]),
        .o_data (edge_head[b]),
        .o_empty(),
        .o_full (),
        .o_free (edge_free[b])
    );

  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  // A read-modify-write read is never issued to a bank in the cycle after a
  // read of that bank or in its write-back cycle. A bank's reads are then two
  // cycles apart, and a read misses at most the write of the bank's op just
  // before it, which the bank's forwarding entry covers. One op issues a
  // cycle, from the lowest-numbered free bank with an edge, so every pipeline
  // stage holds at most one op. A bank that has just issued is not free in
  // the next cycle, so the banks take turns when both have edges.
  assign s1_bank = bank_t'(s1_op_r.chk_index);
  assign s2_bank = bank_t'(s2_op_r.chk_index);

  always_comb begin
    for (int b = 0; b < CHK_BANKS; b++) begin
      bank_free[b] = !wr_en_r[b] && !(s1_valid_r && (s1_bank == bank_t'(b)));
      edge_cand[b] = edge_valid[b] && bank_free[b];
    end
  end

  always_comb begin
    edge_pick = '0;
    for (int b = CHK_BANKS - 1; b >= 0; b--) begin
      if (edge_cand[b]) begin
        edge_pick = bank_t'(b);
      end
    end
  end

  // Scans and leftover reads never meet a write-back, because they run with
  // no edges in flight. Their ready does not look at the bank, which keeps
  // the index out of the ready path of the leftover pass.
  assign o_scan_ready = !i_clr_valid && (wr_en_r == '0) && i_push_room;
  assign edge_any = (edge_cand != '0) && !i_clr_valid && !i_scan_valid && i_push_room;

  // An edge whose bank queue is empty issues straight from the input when
  // no queued edge does, so a narrow ripple does not pay for the queue. Its
  // bank queue is empty and has room, so the ready does not depend on it.
  assign edge_direct = i_edge_valid && (edge_cand == '0) && !edge_valid[edge_bank]
                       && bank_free[edge_bank] && !i_clr_valid && !i_scan_valid && i_push_room;

  always_comb begin
    rd_issue = 1'b0;
    rd_op    = '0;
    edge_pop = '0;
    if (i_scan_valid && o_scan_ready) begin
      rd_issue        = 1'b1;
      rd_op.op        = i_scan_op;
      rd_op.chk_index = i_scan_index;
    end else if (edge_any) begin
      rd_issue            = 1'b1;
      rd_op               = edge_head[edge_pick];
      edge_pop[edge_pick] = 1'b1;
    end else if (edge_direct) begin
      rd_issue = 1'b1;
      rd_op    = i_edge;
    end
  end

  assign rd_bank = bank_t'(rd_op.chk_index);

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
  // Banks
  // ==========================================================================

  // A pivot source keeps the count of one that marks a pivot, so it is not
  // listed as residual.
  assign mark_state = '{count: CNT_W'(1), sum: '0, touched: 1'b1};
  assign mark_bank  = bank_t'(i_mark_index);

  for (genvar b = 0; b < CHK_BANKS; b++) begin : g_bank

    always_comb begin
      ram_req[b]   = 1'b0;
      ram_we[b]    = 1'b0;
      ram_addr[b]  = '0;
      ram_wdata[b] = '0;
      if (i_clr_valid) begin
        ram_req[b]  = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = RAM_AW'(i_clr_index);
      end else if (i_mark_valid && (mark_bank == bank_t'(b))) begin
        ram_req[b]   = 1'b1;
        ram_we[b]    = 1'b1;
        ram_addr[b]  = RAM_AW'(i_mark_index >> CHK_BANK_W);
        ram_wdata[b] = mark_state;
      end else if (wr_en_r[b]) begin
        ram_req[b]   = 1'b1;
        ram_we[b]    = 1'b1;
        ram_addr[b]  = RAM_AW'(wr_index_r[b] >> CHK_BANK_W);
        ram_wdata[b] = wr_state_r[b];
      end else if (rd_issue && (rd_bank == bank_t'(b))) begin
        ram_req[b]  = 1'b1;
        ram_addr[b] = RAM_AW'(rd_op.chk_index >> CHK_BANK_W);
      end
    end

    pen_ecc_sp #(
        .WIDTH(STATE_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_req   (ram_req[b]),
        .i_we    (ram_we[b]),
        .i_addr  (ram_addr[b]),
        .i_wdata (ram_wdata[b]),
        .o_rvalid(ram_rvalid[b]),
        .o_rdata (ram_rdata[b]),
        .o_ce    (ram_ce[b]),
        .o_ue    (ram_ue[b])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_en_r[b]    <= 1'b0;
        fw_valid_r[b] <= 1'b0;
      end else begin
        wr_en_r[b] <= wr_en_nxt && (s2_bank == bank_t'(b));
        fw_valid_r[b] <= !i_flush && !(i_mark_valid && (mark_bank == bank_t'(b)))
                         && (fw_valid_r[b] || (wr_en_nxt && (s2_bank == bank_t'(b))));
      end
    end

    always_ff @(posedge i_clk) begin
      if (wr_en_nxt && (s2_bank == bank_t'(b))) begin
        wr_index_r[b] <= s2_op_r.chk_index;
        wr_state_r[b] <= new_state;
      end
    end

  end

  // ==========================================================================
  // Modify
  // ==========================================================================

  assign fw_hit = fw_valid_r[s2_bank] && (wr_index_r[s2_bank] == s2_op_r.chk_index);

  always_comb begin
    if (fw_hit) begin
      cur_state = wr_state_r[s2_bank];
    end else begin
      cur_state = chk_state_t'(ram_rdata[s2_bank]);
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
  // Results
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r <= 1'b0;
    end else begin
      push_valid_r <= push_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    push_r <= '{var_index: new_state.sum, chk_index: s2_op_r.chk_index};
  end

  assign o_read_valid = s2_valid_r && ((s2_op_r.op == CHK_OP_READ) || (s2_op_r.op == CHK_OP_LIST));
  assign o_read_index = s2_op_r.chk_index;
  assign o_read_state = cur_state;

  assign o_push_valid = push_valid_r;
  assign o_push = push_r;
  assign o_busy = (edge_valid != '0) || s1_valid_r || s2_valid_r || (wr_en_r != '0) || push_valid_r;
  assign o_ce = (ram_rvalid & ram_ce) != '0;
  assign o_ue = (ram_rvalid & ram_ue) != '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_read_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> ram_rvalid[s2_bank]);

  a_one_read_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ram_rvalid));

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clr_valid |-> edge_valid == '0 && wr_en_r == '0 && !s1_valid_r && !s2_valid_r);

  a_scan_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan_valid |-> edge_valid == '0);

  a_no_write_over_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> !wr_en_r[rd_bank]);

  a_rmw_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_issue && (rd_op.op == CHK_OP_INC || rd_op.op == CHK_OP_DEC)
    |=> !rd_issue || (rd_bank != $past(
      rd_bank
  )));

  a_build_only_inc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_op_r.op == CHK_OP_INC |-> !push_valid_nxt);

  a_dec_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && !ram_ue[s2_bank] && s2_op_r.op == CHK_OP_DEC |-> cur_state.count != '0);

  // A check at one holds only the variable in its XOR field, so a decrement
  // for any other variable would reach a resolving check.
  a_dec_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && !ram_ue[s2_bank] && s2_op_r.op == CHK_OP_DEC && cur_state.count == CNT_W'(1)
    |-> cur_state.sum == s2_op_r.var_index);

  // The leftover pass runs once every erased variable is resolved or inactive
  a_left_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read_valid && s2_op_r.op == CHK_OP_READ && !ram_ue[s2_bank] |-> cur_state.count <= CNT_W'(1));

  a_scan_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_scan_valid |-> i_scan_op inside {CHK_OP_SCAN, CHK_OP_READ, CHK_OP_LIST});

  // Pivot sources are marked while no edge or read is in the pipeline
  a_mark_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mark_valid |-> !i_clr_valid && !i_scan_valid && edge_valid == '0 && wr_en_r == '0
                     && !s1_valid_r && !s2_valid_r);

endmodule
