// ============================================================================
// pen_peel_queue.sv : ripple queue, record RAM and their FIFOs
// ============================================================================

module pen_peel_queue
  import pen_pkg::*;
  import pen_peel_pkg::*;
#(
    parameter int unsigned RECORDS = RECORD_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // sequencing
    input  peel_state_e i_state,
    input  logic        i_flush,
    input  logic        i_err,
    output logic        o_empty,
    output logic        o_read_idle,

    // checks reaching a count of one
    input  logic i_push_valid,
    input  rec_t i_push,
    output logic o_push_room,

    // ripple entries to the variable pipeline
    output logic o_pop_valid,
    output rec_t o_pop,
    input  logic i_pop_ready,

    // resolved variables from the variable pipeline
    input  logic i_new_valid,
    input  rec_t i_new,
    output logic o_new_room,

    // resolved variables to the column lookups
    output logic o_lk_valid,
    output rec_t o_lk,
    input  logic i_lk_pop,

    // residual list written behind the record
    input logic             i_list_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Reduced builds address fewer words than an index can name.
    input logic [REC_W-1:0] i_list_addr,
    // verilator lint_on UNUSEDSIGNAL
    input rec_t             i_list,

    // record reads of the data phase
    input  logic             i_rec_req_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Reduced builds address fewer words than an index can name.
    input  logic [REC_W-1:0] i_rec_req,
    // verilator lint_on UNUSEDSIGNAL
    output logic             o_rec_req_ready,
    output logic             o_rec_rsp_valid,
    output rec_t             o_rec_rsp,
    output logic             o_rec_rsp_ecc,

    // SEC-DED events
    output logic o_ce,
    output logic o_ue,
    output logic o_err
);

  localparam int unsigned Q_ADDR_W = $clog2(RECORDS);
  localparam int unsigned Q_CNT_W = REC_W + 1;
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned REC_BITS = $bits(rec_t);

  // Room for the results of every op in flight in a pipeline and one more
  localparam logic [FIFO_CNT_W-1:0] ROOM = FIFO_CNT_W'(4);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // ripple and record FIFOs
  logic                  push_valid;
  rec_t                  push_head;
  logic [FIFO_CNT_W-1:0] push_free;
  logic                  push_pop;
  logic                  bypass;
  logic                  pop_push;
  rec_t                  pop_in;
  logic                  pop_valid;
  logic [FIFO_CNT_W-1:0] pop_free;
  logic                  lk_valid;
  logic [FIFO_CNT_W-1:0] lk_free;
  logic                  rec_valid;
  rec_t                  rec_head;
  logic [FIFO_CNT_W-1:0] rec_free;
  logic                  rec_pop;

  // queue and record RAM
  logic                  q_scan;
  logic                  q_drain;
  logic [   Q_CNT_W-1:0] q_head_r;
  logic [   Q_CNT_W-1:0] q_head_nxt;
  logic [   Q_CNT_W-1:0] q_tail_r;
  logic [   Q_CNT_W-1:0] q_tail_nxt;
  logic [   Q_CNT_W-1:0] rec_wr_r;
  logic [   Q_CNT_W-1:0] rec_wr_nxt;
  logic                  q_pop_issue;
  logic                  q_pop_s1_r;
  logic                  q_pop_s2_r;
  logic                  q_ext_issue;
  logic                  q_ext_s1_r;
  logic                  q_ext_s2_r;
  logic                  q_req;
  logic                  q_we;
  logic [  Q_ADDR_W-1:0] q_addr;
  rec_t                  q_wdata;
  logic                  q_rvalid;
  logic [  REC_BITS-1:0] q_rdata;
  rec_t                  q_word;
  logic                  q_ce;
  logic                  q_ue;
  logic                  q_peel;

  // ==========================================================================
  // Ripple and record FIFOs
  // ==========================================================================

  assign q_drain = (i_state == ST_PEEL);
  assign q_scan = (i_state == ST_SCAN);

  // A push that finds the queue empty goes straight to the pop FIFO. This
  // takes the queue RAM out of the loop when the ripple is a single chain.
  assign bypass = i_push_valid && q_drain && !push_valid
                  && (q_head_r == q_tail_r) && !q_pop_s1_r && !q_pop_s2_r
                  && (pop_free != '0);

  pen_fifo #(
      .WIDTH(REC_BITS),
      .DEPTH(FIFO_DEPTH)
  ) u_push_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_push_valid && !bypass),
      .i_data (i_push),
      .i_pop  (push_pop),
      .o_valid(push_valid),
      .o_data (push_head),
      .o_empty(),
      .o_full (),
      .o_free (push_free)
  );

  assign pop_push = q_pop_s2_r || bypass;
  assign pop_in   = bypass ? i_push : q_word;

  pen_fifo #(
      .WIDTH(REC_BITS),
      .DEPTH(FIFO_DEPTH)
  ) u_pop_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (pop_push),
      .i_data (pop_in),
      .i_pop  (pop_valid && !i_err && i_pop_ready),
      .o_valid(pop_valid),
      .o_data (o_pop),
      .o_empty(),
      .o_full (),
      .o_free (pop_free)
  );

  pen_fifo #(
      .WIDTH(REC_BITS),
      .DEPTH(FIFO_DEPTH)
  ) u_lk_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_new_valid),
      .i_data (i_new),
      .i_pop  (i_lk_pop),
      .o_valid(lk_valid),
      .o_data (o_lk),
      .o_empty(),
      .o_full (),
      .o_free (lk_free)
  );

  pen_fifo #(
      .WIDTH(REC_BITS),
      .DEPTH(FIFO_DEPTH)
  ) u_rec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_new_valid),
      .i_data (i_new),
      .i_pop  (rec_pop),
      .o_valid(rec_valid),
      .o_data (rec_head),
      .o_empty(),
      .o_full (),
      .o_free (rec_free)
  );

  assign o_pop_valid = pop_valid;
  assign o_lk_valid = lk_valid;
  assign o_push_room = (push_free >= ROOM);
  assign o_new_room = (lk_free >= ROOM) && (rec_free >= ROOM);

  // ==========================================================================
  // Queue and record RAM
  // ==========================================================================

  // Every check is queued at most once, so the queue never wraps, and the
  // record entry of a pop is written below that pop's slot. Both share one
  // RAM without overlap. A queue entry holds the check and the variable left
  // in it when it reached a count of one. The check is stale exactly when that
  // variable has been resolved since, which the variable pipeline detects, so
  // a popped entry needs no second read of the check state.
  assign q_peel = q_scan || q_drain;
  assign rec_pop = q_peel && rec_valid;
  assign push_pop = q_peel && !rec_valid && push_valid;
  assign q_pop_issue = q_drain && !i_err && !rec_valid && !push_valid
                       && (q_head_r != q_tail_r)
                       && (pop_free > FIFO_CNT_W'(q_pop_s1_r) + FIFO_CNT_W'(q_pop_s2_r));
  assign q_ext_issue = i_rec_req_valid && o_rec_req_ready;

  always_comb begin
    q_req   = 1'b0;
    q_we    = 1'b0;
    q_addr  = '0;
    q_wdata = '0;
    if (i_list_valid) begin
      q_req   = 1'b1;
      q_we    = 1'b1;
      q_addr  = Q_ADDR_W'(i_list_addr);
      q_wdata = i_list;
    end else if (rec_pop) begin
      q_req   = 1'b1;
      q_we    = 1'b1;
      q_addr  = Q_ADDR_W'(rec_wr_r);
      q_wdata = rec_head;
    end else if (push_pop) begin
      q_req   = 1'b1;
      q_we    = 1'b1;
      q_addr  = Q_ADDR_W'(q_tail_r);
      q_wdata = push_head;
    end else if (q_pop_issue) begin
      q_req  = 1'b1;
      q_addr = Q_ADDR_W'(q_head_r);
    end else if (q_ext_issue) begin
      q_req  = 1'b1;
      q_addr = Q_ADDR_W'(i_rec_req);
    end
  end

  pen_ecc_sp #(
      .WIDTH(REC_BITS),
      .DEPTH(RECORDS)
  ) u_queue_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (q_req),
      .i_we    (q_we),
      .i_addr  (q_addr),
      .i_wdata (q_wdata),
      .o_rvalid(q_rvalid),
      .o_rdata (q_rdata),
      .o_ce    (q_ce),
      .o_ue    (q_ue)
  );

  always_comb begin
    q_head_nxt = q_head_r;
    q_tail_nxt = q_tail_r;
    rec_wr_nxt = rec_wr_r;
    if (i_flush) begin
      q_head_nxt = '0;
      q_tail_nxt = '0;
      rec_wr_nxt = '0;
    end else begin
      if (q_pop_issue || bypass) begin
        q_head_nxt = q_head_r + 1'b1;
      end
      if (push_pop || bypass) begin
        q_tail_nxt = q_tail_r + 1'b1;
      end
      if (rec_pop) begin
        rec_wr_nxt = rec_wr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_head_r   <= '0;
      q_tail_r   <= '0;
      rec_wr_r   <= '0;
      q_pop_s1_r <= 1'b0;
      q_pop_s2_r <= 1'b0;
      q_ext_s1_r <= 1'b0;
      q_ext_s2_r <= 1'b0;
    end else begin
      q_head_r   <= q_head_nxt;
      q_tail_r   <= q_tail_nxt;
      rec_wr_r   <= rec_wr_nxt;
      q_pop_s1_r <= q_pop_issue;
      q_pop_s2_r <= q_pop_s1_r;
      q_ext_s1_r <= q_ext_issue && !q_pop_issue && !rec_pop && !push_pop;
      q_ext_s2_r <= q_ext_s1_r;
    end
  end

  // The elimination walks and the location phase read the record through
  // the same port
  assign o_rec_req_ready = ((i_state == ST_IDLE) || (i_state == ST_ELIM) || (i_state == ST_LOCATE)
                            || (i_state == ST_RESUME)) && i_rst_n;
  assign q_word = rec_t'(q_rdata);
  assign o_rec_rsp_valid = q_ext_s2_r && i_rst_n;
  assign o_rec_rsp = q_word;
  assign o_rec_rsp_ecc = q_ext_s2_r && q_ue;

  // ==========================================================================
  // Status and SEC-DED events
  // ==========================================================================

  assign o_empty = (q_head_r == q_tail_r) && !q_pop_s1_r && !q_pop_s2_r && !pop_valid
                   && !lk_valid && !rec_valid && !push_valid;
  assign o_read_idle = !q_pop_s1_r && !q_pop_s2_r;

  assign o_ce = q_rvalid && q_ce;
  assign o_ue = q_rvalid && q_ue;
  assign o_err = q_rvalid && q_ue && q_peel;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_pop || bypass |-> q_tail_r < Q_CNT_W'(RECORDS));

  a_head_behind_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_head_r <= q_tail_r);

  a_bypass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass |-> !push_pop && !q_pop_issue);

  a_record_below_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_pop |-> rec_wr_r < q_head_r);

  a_pop_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_pop_s2_r || q_ext_s2_r |-> q_rvalid);

  a_data_ports_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rec_req_valid && o_rec_req_ready) |-> !q_pop_issue && !rec_pop && !push_pop);

  a_list_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_list_valid |-> !rec_pop && !push_pop && !q_pop_issue && !q_ext_issue
                     && (i_state == ST_RESID || i_state == ST_RESUME));

  a_list_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_list_valid |-> Q_CNT_W'(i_list_addr) < Q_CNT_W'(RECORDS));

  a_ext_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    q_ext_issue && !q_pop_issue && !rec_pop && !push_pop |-> ##2 o_rec_rsp_valid);

endmodule
