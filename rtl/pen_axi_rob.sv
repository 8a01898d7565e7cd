// ============================================================================
// pen_axi_rob.sv : read reorder buffer and in-order delivery
// ============================================================================

module pen_axi_rob
  import pen_pkg::*;
#(
    parameter int unsigned PORT_W = $clog2(RD_PORTS),
    parameter int unsigned LEN_W  = $clog2(RD_BURST_MAX) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Burst granted an ID, and ID released
    input  logic                i_alloc_valid,
    input  logic [AXI_ID_W-1:0] i_alloc_id,
    input  logic [  PORT_W-1:0] i_alloc_port,
    input  logic [   LEN_W-1:0] i_alloc_beats,
    input  logic                i_alloc_last,
    output logic                o_free_valid,
    output logic [AXI_ID_W-1:0] o_free_id,
    output logic [  PORT_W-1:0] o_free_port,

    // AXI read data, always accepted out of reset
    input logic [AXI_ID_W-1:0] i_rid,
    input logic [  DATA_W-1:0] i_rdata,
    // EXOKAY counts as OKAY, so only the error bit of the response is used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [         1:0] i_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                i_rlast,
    input logic                i_rvalid,

    // Requester responses
    output logic    [RD_PORTS-1:0] o_rd_rsp_valid,
    output rd_rsp_t [RD_PORTS-1:0] o_rd_rsp,
    input  logic    [RD_PORTS-1:0] i_rd_rsp_ready,

    output logic o_err_burst,
    output logic o_ecc_ce,
    output logic o_ecc_ue,
    output logic o_busy
);

  localparam int unsigned IDS = RD_OUTSTANDING;
  localparam int unsigned BEAT_W = $clog2(RD_BURST_MAX);
  localparam int unsigned ROB_DEPTH = IDS * RD_BURST_MAX;
  localparam int unsigned ROB_AW = $clog2(ROB_DEPTH);
  localparam int unsigned ROB_W = DATA_W + 1;
  localparam int unsigned LIST_W = $clog2(IDS);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);
  localparam int unsigned RSP_W = $bits(rd_rsp_t);
  localparam int unsigned LATENCY = 2;

  // ==========================================================================
  // Read data intake
  // ==========================================================================

  logic                r_valid_r;
  logic [AXI_ID_W-1:0] r_id_r;
  logic [  DATA_W-1:0] r_data_r;
  logic                r_err_r;
  logic                r_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    r_id_r   <= i_rid;
    r_data_r <= i_rdata;
    r_err_r  <= i_rresp[1];
    r_last_r <= i_rlast;
  end

  // ==========================================================================
  // Per-ID state
  // ==========================================================================

  logic [     IDS-1:0]                             id_live_r;
  logic [     IDS-1:0]                             id_live_nxt;
  logic [     IDS-1:0][   LEN_W-1:0]               id_beats_r;
  logic [     IDS-1:0][   LEN_W-1:0]               id_beats_nxt;
  logic [     IDS-1:0]                             id_last_r;
  logic [     IDS-1:0]                             id_last_nxt;
  logic [     IDS-1:0][   LEN_W-1:0]               id_arrived_r;
  logic [     IDS-1:0][   LEN_W-1:0]               id_arrived_nxt;
  logic [     IDS-1:0]                             id_err_r;
  logic [     IDS-1:0]                             id_err_nxt;

  // ==========================================================================
  // Per-requester ID lists
  // ==========================================================================

  logic [RD_PORTS-1:0][     IDS-1:0][AXI_ID_W-1:0] list_id_r;
  logic [RD_PORTS-1:0][  LIST_W-1:0]               list_wr_r;
  logic [RD_PORTS-1:0][  LIST_W-1:0]               list_wr_nxt;
  logic [RD_PORTS-1:0][  LIST_W-1:0]               list_rd_r;
  logic [RD_PORTS-1:0][  LIST_W-1:0]               list_rd_nxt;
  logic [RD_PORTS-1:0][    LIST_W:0]               list_count_r;
  logic [RD_PORTS-1:0][    LIST_W:0]               list_count_nxt;
  logic [RD_PORTS-1:0]                             head_valid_r;
  logic [RD_PORTS-1:0]                             head_valid_nxt;
  logic [RD_PORTS-1:0][AXI_ID_W-1:0]               head_id_r;
  logic [RD_PORTS-1:0][AXI_ID_W-1:0]               head_id_nxt;
  logic [RD_PORTS-1:0][   LEN_W-1:0]               head_sent_r;
  logic [RD_PORTS-1:0][   LEN_W-1:0]               head_sent_nxt;
  logic [RD_PORTS-1:0][   LEN_W-1:0]               head_beats_r;
  logic [RD_PORTS-1:0][   LEN_W-1:0]               head_beats_nxt;
  logic [RD_PORTS-1:0]                             head_last_r;
  logic [RD_PORTS-1:0]                             head_last_nxt;
  logic [RD_PORTS-1:0]                             head_ready;
  logic [RD_PORTS-1:0]                             head_final;

  // The head of each list, its sent count, burst length and last flag are
  // kept in registers to keep the list and ID reads out of the buffer read
  // address and the final beat test.
  always_comb begin
    for (int p = 0; p < RD_PORTS; p++) begin
      head_ready[p] = head_valid_r[p] && (id_arrived_r[head_id_r[p]] != head_sent_r[p]);
      head_final[p] = (head_sent_r[p] + 1'b1) == head_beats_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < RD_PORTS; p++) begin
      if (i_alloc_valid && (i_alloc_port == PORT_W'(p))) begin
        list_id_r[p][list_wr_r[p]] <= i_alloc_id;
      end
    end
  end

  // ==========================================================================
  // Delivery arbitration and buffer read
  // ==========================================================================

  logic [RD_PORTS-1:0][OUT_W:0] pending_r;
  logic [RD_PORTS-1:0][OUT_W:0] pending_nxt;
  logic [RD_PORTS-1:0]          out_room;
  logic [RD_PORTS-1:0]          out_pop;
  logic [RD_PORTS-1:0]          send_req;
  logic [  PORT_W-1:0]          send_port;
  logic                         send;
  logic [AXI_ID_W-1:0]          send_id;
  logic [   LEN_W-1:0]          send_beat;
  logic                         send_final;

  // A beat leaves the buffer only with room in its own requester's queue for
  // it and for every beat already on its way there. A requester that holds
  // ready low then stalls only its own beats.
  always_comb begin
    for (int p = 0; p < RD_PORTS; p++) begin
      out_room[p] = pending_r[p] < (OUT_W + 1)'(OUT_DEPTH);
    end
  end

  assign send_req = head_ready & out_room;
  assign send     = |send_req;
  // The sending requester's head is picked by compare, because an index
  // into RD_PORTS entries, not a power of two, could read past the last.
  logic send_last;

  always_comb begin
    send_id    = '0;
    send_beat  = '0;
    send_final = 1'b0;
    send_last  = 1'b0;
    for (int p = 0; p < RD_PORTS; p++) begin
      if (send_port == PORT_W'(p)) begin
        send_id    = head_id_r[p];
        send_beat  = head_sent_r[p];
        send_final = head_final[p];
        send_last  = head_last_r[p];
      end
    end
  end

  pen_axi_arb #(
      .N(RD_PORTS)
  ) u_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (send_req),
      .i_take (send),
      .o_index(send_port)
  );

  // ==========================================================================
  // Reorder buffer
  // ==========================================================================

  logic              rob_we;
  logic [ROB_AW-1:0] rob_waddr;
  logic [ ROB_W-1:0] rob_wdata;
  logic [ROB_AW-1:0] rob_raddr;
  logic              rob_rvalid;
  logic [ ROB_W-1:0] rob_rdata;
  logic              rob_ce;
  logic              rob_ue;

  assign rob_we    = r_valid_r;
  assign rob_waddr = {r_id_r, id_arrived_r[r_id_r][BEAT_W-1:0]};
  assign rob_wdata = {r_err_r, r_data_r};
  assign rob_raddr = {send_id, send_beat[BEAT_W-1:0]};

  pen_ecc_tp #(
      .WIDTH(ROB_W),
      .DEPTH(ROB_DEPTH)
  ) u_rob (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (rob_we),
      .i_waddr (rob_waddr),
      .i_wdata (rob_wdata),
      .i_re    (send),
      .i_raddr (rob_raddr),
      .o_rvalid(rob_rvalid),
      .o_rdata (rob_rdata),
      .o_ce    (rob_ce),
      .o_ue    (rob_ue)
  );

  // Port and last flag alongside the buffer read
  logic [LATENCY-1:0]             pipe_valid_r;
  logic [LATENCY-1:0][PORT_W-1:0] pipe_port_r;
  logic [LATENCY-1:0]             pipe_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[LATENCY-2:0], send};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_port_r <= {pipe_port_r[LATENCY-2:0], send_port};
    pipe_last_r <= {pipe_last_r[LATENCY-2:0], send_final && send_last};
  end

  // ==========================================================================
  // State update
  // ==========================================================================

  logic free_valid_nxt;
  logic err_burst_nxt;

  always_comb begin
    id_live_nxt    = id_live_r;
    id_beats_nxt   = id_beats_r;
    id_last_nxt    = id_last_r;
    id_arrived_nxt = id_arrived_r;
    id_err_nxt     = id_err_r;
    list_wr_nxt    = list_wr_r;
    list_rd_nxt    = list_rd_r;
    list_count_nxt = list_count_r;
    free_valid_nxt = 1'b0;
    err_burst_nxt  = 1'b0;

    // burst reserved
    if (i_alloc_valid) begin
      id_live_nxt[i_alloc_id]    = 1'b1;
      id_beats_nxt[i_alloc_id]   = i_alloc_beats;
      id_last_nxt[i_alloc_id]    = i_alloc_last;
      id_arrived_nxt[i_alloc_id] = '0;
      id_err_nxt[i_alloc_id]     = 1'b0;
    end

    // beat arrived
    if (r_valid_r) begin
      id_arrived_nxt[r_id_r] = id_arrived_r[r_id_r] + 1'b1;
      id_err_nxt[r_id_r]     = id_err_r[r_id_r] | r_err_r;
      err_burst_nxt          = r_last_r && (id_err_r[r_id_r] || r_err_r);
    end

    // beat sent, ID released after the last
    if (send) begin
      if (send_final) begin
        id_live_nxt[send_id] = 1'b0;
        free_valid_nxt       = 1'b1;
      end
    end

    // list heads
    head_valid_nxt = head_valid_r;
    head_id_nxt    = head_id_r;
    head_sent_nxt  = head_sent_r;
    head_beats_nxt = head_beats_r;
    head_last_nxt  = head_last_r;
    for (int p = 0; p < RD_PORTS; p++) begin
      if (send && send_port == PORT_W'(p)) begin
        head_sent_nxt[p] = send_beat + 1'b1;
      end
      if (send && send_final && send_port == PORT_W'(p)) begin
        head_sent_nxt[p] = '0;
        if (list_count_r[p] > (LIST_W + 1)'(1)) begin
          head_id_nxt[p]    = list_id_r[p][list_rd_r[p]+1'b1];
          head_beats_nxt[p] = id_beats_r[list_id_r[p][list_rd_r[p]+1'b1]];
          head_last_nxt[p]  = id_last_r[list_id_r[p][list_rd_r[p]+1'b1]];
        end else begin
          head_valid_nxt[p] = i_alloc_valid && (i_alloc_port == PORT_W'(p));
          head_id_nxt[p]    = i_alloc_id;
          head_beats_nxt[p] = i_alloc_beats;
          head_last_nxt[p]  = i_alloc_last;
        end
      end else if (!head_valid_r[p] && i_alloc_valid && (i_alloc_port == PORT_W'(p))) begin
        head_valid_nxt[p] = 1'b1;
        head_id_nxt[p]    = i_alloc_id;
        head_sent_nxt[p]  = '0;
        head_beats_nxt[p] = i_alloc_beats;
        head_last_nxt[p]  = i_alloc_last;
      end
    end

    for (int p = 0; p < RD_PORTS; p++) begin
      list_wr_nxt[p] = list_wr_r[p] + LIST_W'(i_alloc_valid && (i_alloc_port == PORT_W'(p)));
      list_rd_nxt[p] = list_rd_r[p] + LIST_W'(send && send_final && (send_port == PORT_W'(p)));
      list_count_nxt[p] = list_count_r[p]
                        + (LIST_W + 1)'(i_alloc_valid && (i_alloc_port == PORT_W'(p)))
                        - (LIST_W + 1)'(send && send_final && (send_port == PORT_W'(p)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_live_r    <= '0;
      id_beats_r   <= '0;
      id_last_r    <= '0;
      id_arrived_r <= '0;
      id_err_r     <= '0;
      list_wr_r    <= '0;
      list_rd_r    <= '0;
      list_count_r <= '0;
      head_valid_r <= '0;
      head_id_r    <= '0;
      head_sent_r  <= '0;
      head_beats_r <= '0;
      head_last_r  <= '0;
      o_free_valid <= 1'b0;
      o_free_id    <= '0;
      o_free_port  <= '0;
      o_err_burst  <= 1'b0;
    end else begin
      id_live_r    <= id_live_nxt;
      id_beats_r   <= id_beats_nxt;
      id_last_r    <= id_last_nxt;
      id_arrived_r <= id_arrived_nxt;
      id_err_r     <= id_err_nxt;
      list_wr_r    <= list_wr_nxt;
      list_rd_r    <= list_rd_nxt;
      list_count_r <= list_count_nxt;
      head_valid_r <= head_valid_nxt;
      head_id_r    <= head_id_nxt;
      head_sent_r  <= head_sent_nxt;
      head_beats_r <= head_beats_nxt;
      head_last_r  <= head_last_nxt;
      o_free_valid <= free_valid_nxt;
      o_free_id    <= send_id;
      o_free_port  <= send_port;
      o_err_burst  <= err_burst_nxt;
    end
  end

  // ==========================================================================
  // Response queue of each requester
  // ==========================================================================

  rd_rsp_t rsp_in;

  assign rsp_in = '{
          data: rob_rdata[DATA_W-1:0],
          bus_error: rob_rdata[DATA_W],
          ecc_error: rob_ue,
          last: pipe_last_r[LATENCY-1]
      };

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_out
    logic out_valid;

    /* verilator lint_off PINCONNECTEMPTY */
    pen_fifo #(
        .WIDTH(RSP_W),
        .DEPTH(OUT_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(1'b0),
        .i_push (rob_rvalid && (pipe_port_r[LATENCY-1] == PORT_W'(p))),
        .i_data (rsp_in),
        .i_pop  (out_pop[p]),
        .o_valid(out_valid),
        .o_data (o_rd_rsp[p]),
        .o_empty(),
        .o_full (),
        .o_free ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign o_rd_rsp_valid[p] = out_valid && i_rst_n;
    assign out_pop[p] = o_rd_rsp_valid[p] && i_rd_rsp_ready[p];
    assign pending_nxt[p]    = pending_r[p]
                             + (OUT_W + 1)'(send && (send_port == PORT_W'(p)))
                             - (OUT_W + 1)'(out_pop[p]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_nxt;
    end
  end

  assign o_ecc_ce = rob_rvalid && rob_ce;
  assign o_ecc_ue = rob_rvalid && rob_ue;
  assign o_busy   = (|id_live_r) || (pending_r != '0) || r_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_r_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> id_live_r[r_id_r]);

  a_rob_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid_r |-> id_arrived_r[r_id_r] < id_beats_r[r_id_r]);

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid_r |-> r_last_r == ((id_arrived_r[r_id_r] + 1'b1) == id_beats_r[r_id_r]));

  a_alloc_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> !id_live_r[i_alloc_id]);

  a_alloc_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> (i_alloc_beats != '0 && i_alloc_beats <= LEN_W'(RD_BURST_MAX)));

  a_send_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send |-> (id_live_r[send_id] && send_beat < id_arrived_r[send_id]));

  a_rob_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rob_rvalid == pipe_valid_r[LATENCY-1]);

  a_send_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> out_room[send_port]);

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_list_checks
    a_pending_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r[p] <= (OUT_W + 1)'(OUT_DEPTH));

    a_rsp_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_rsp_valid[p] && !i_rd_rsp_ready[p]) |=> (o_rd_rsp_valid[p] && $stable(
        o_rd_rsp[p]
    )));

    a_head_matches_list :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r[p] == (list_count_r[p] != '0)
      && (!head_valid_r[p] || head_id_r[p] == list_id_r[p][list_rd_r[p]]));

    a_head_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r[p] |-> (head_beats_r[p] == id_beats_r[head_id_r[p]])
      && (head_last_r[p] == id_last_r[head_id_r[p]]));

    a_list_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) list_count_r[p] <= (LIST_W + 1)'(IDS));
  end

endmodule
