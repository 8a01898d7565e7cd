// ============================================================================
// pen_axi_wr.sv : write path of the AXI master
// ============================================================================

module pen_axi_wr
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Requester commands, beats and responses
    input  logic     [WR_PORTS-1:0] i_wr_req_valid,
    input  wr_req_t  [WR_PORTS-1:0] i_wr_req,
    output logic     [WR_PORTS-1:0] o_wr_req_ready,
    input  logic     [WR_PORTS-1:0] i_wr_beat_valid,
    input  wr_beat_t [WR_PORTS-1:0] i_wr_beat,
    output logic     [WR_PORTS-1:0] o_wr_beat_ready,
    output logic     [WR_PORTS-1:0] o_wr_rsp_valid,
    output wr_rsp_t                 o_wr_rsp,

    // AXI write address, data and response
    output logic [AXI_ID_W-1:0] o_awid,
    output logic [  ADDR_W-1:0] o_awaddr,
    output logic [         7:0] o_awlen,
    output logic                o_awvalid,
    input  logic                i_awready,
    output logic [  DATA_W-1:0] o_wdata,
    output logic [  STRB_W-1:0] o_wstrb,
    output logic                o_wlast,
    output logic                o_wvalid,
    input  logic                i_wready,
    input  logic [AXI_ID_W-1:0] i_bid,
    // EXOKAY counts as OKAY, so only the error bit of the response is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         1:0] i_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                i_bvalid,

    output logic o_err,
    output logic o_busy
);

  localparam int unsigned BEAT_SHIFT = $clog2(STRB_W);
  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_SHIFT;
  localparam int unsigned PAGE_BEATS = 4096 / STRB_W;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);
  localparam int unsigned IDS = WR_OUTSTANDING;
  localparam int unsigned ID_W = $clog2(IDS);
  localparam int unsigned PORT_W = (WR_PORTS > 1) ? $clog2(WR_PORTS) : 1;
  localparam int unsigned LEN_W = WBEATS_W;
  localparam int unsigned CNT_BITS = $clog2(WR_BURST_MAX);
  localparam int unsigned QUEUE_DEPTH = WR_OUTSTANDING;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned WOUT_DEPTH = 2;

  // ==========================================================================
  // Per-requester split state
  // ==========================================================================

  logic [WR_PORTS-1:0]                  cmd_busy_r;
  logic [WR_PORTS-1:0]                  cmd_busy_nxt;
  logic [WR_PORTS-1:0][BEAT_ADDR_W-1:0] cmd_addr_r;
  logic [WR_PORTS-1:0][BEAT_ADDR_W-1:0] cmd_addr_nxt;
  logic [WR_PORTS-1:0][      LEN_W-1:0] cmd_left_r;
  logic [WR_PORTS-1:0][      LEN_W-1:0] cmd_left_nxt;
  logic [WR_PORTS-1:0][       PAGE_W:0] page_left;
  logic [WR_PORTS-1:0][      LEN_W-1:0] burst_beats;
  logic [WR_PORTS-1:0]                  burst_last;

  // A command of at most 64 beats crosses at most one 4 KiB boundary. Every
  // burst but the last ends at a page boundary, so the next burst address is
  // the next page, and after the last burst the address is not used again.
  always_comb begin
    for (int p = 0; p < WR_PORTS; p++) begin
      page_left[p]  = (PAGE_W + 1)'(PAGE_BEATS) - {1'b0, cmd_addr_r[p][PAGE_W-1:0]};
      burst_last[p] = (PAGE_W + 1)'(cmd_left_r[p]) <= page_left[p];
      if (burst_last[p]) begin
        burst_beats[p] = cmd_left_r[p];
      end else begin
        burst_beats[p] = page_left[p][LEN_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Response queues, one entry a burst in issue order
  // ==========================================================================

  logic [WR_PORTS-1:0][QUEUE_DEPTH-1:0] rq_done_r;
  logic [WR_PORTS-1:0][QUEUE_DEPTH-1:0] rq_done_nxt;
  logic [WR_PORTS-1:0][QUEUE_DEPTH-1:0] rq_err_r;
  logic [WR_PORTS-1:0][QUEUE_DEPTH-1:0] rq_err_nxt;
  logic [WR_PORTS-1:0][QUEUE_DEPTH-1:0] rq_last_r;
  logic [WR_PORTS-1:0][QUEUE_DEPTH-1:0] rq_last_nxt;
  logic [WR_PORTS-1:0][    QUEUE_W-1:0] rq_wr_r;
  logic [WR_PORTS-1:0][    QUEUE_W-1:0] rq_wr_nxt;
  logic [WR_PORTS-1:0][    QUEUE_W-1:0] rq_rd_r;
  logic [WR_PORTS-1:0][    QUEUE_W-1:0] rq_rd_nxt;
  logic [WR_PORTS-1:0][      QUEUE_W:0] rq_count_r;
  logic [WR_PORTS-1:0][      QUEUE_W:0] rq_count_nxt;
  logic [WR_PORTS-1:0]                  rq_room;
  logic [WR_PORTS-1:0]                  rq_head_done;
  logic [WR_PORTS-1:0]                  cmd_err_r;
  logic [WR_PORTS-1:0]                  cmd_err_nxt;

  always_comb begin
    for (int p = 0; p < WR_PORTS; p++) begin
      rq_room[p]      = rq_count_r[p] < (QUEUE_W + 1)'(QUEUE_DEPTH);
      rq_head_done[p] = (rq_count_r[p] != '0) && rq_done_r[p][rq_rd_r[p]];
    end
  end

  // ==========================================================================
  // Address issue and ID grant
  // ==========================================================================

  logic [     IDS-1:0]              id_free_r;
  logic [     IDS-1:0]              id_free_nxt;
  logic [     IDS-1:0][ PORT_W-1:0] id_port_r;
  logic [     IDS-1:0][QUEUE_W-1:0] id_slot_r;
  logic [    ID_W-1:0]              id_pick;
  logic [WR_PORTS-1:0]              aw_req;
  logic [  PORT_W-1:0]              aw_port;
  logic                             aw_take;
  logic [   QUEUE_W:0]              wq_count_r;

  always_comb begin
    id_pick = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (id_free_r[i]) begin
        id_pick = ID_W'(i);
      end
    end
  end

  // The grant stays on a port until the last burst of its command, so the
  // two bursts of a command split at 4 KiB take consecutive AW slots and
  // their beats follow each other on W.
  logic                lock_r;
  logic [  PORT_W-1:0] lock_port_r;
  logic [WR_PORTS-1:0] lock_mask;

  always_comb begin
    lock_mask = '1;
    if (lock_r) begin
      lock_mask = '0;
      lock_mask[lock_port_r] = 1'b1;
    end
  end

  assign aw_req = cmd_busy_r & rq_room & lock_mask;
  assign aw_take = !o_awvalid && (|id_free_r) && (wq_count_r < (QUEUE_W + 1)'(QUEUE_DEPTH))
                && (|aw_req);

  pen_axi_arb #(
      .N(WR_PORTS)
  ) u_aw_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (aw_req),
      .i_take (aw_take),
      .o_index(aw_port)
  );

  // Port state is picked by compare, because an index into WR_PORTS
  // entries, not a power of two, could read past the last
  logic [BEAT_ADDR_W-1:0] aw_addr;
  logic [      LEN_W-1:0] aw_left;
  logic [      LEN_W-1:0] aw_beats;
  logic                   aw_last;
  logic [    QUEUE_W-1:0] aw_slot;

  always_comb begin
    aw_addr  = '0;
    aw_left  = '0;
    aw_beats = '0;
    aw_last  = 1'b0;
    aw_slot  = '0;
    for (int p = 0; p < WR_PORTS; p++) begin
      if (aw_port == PORT_W'(p)) begin
        aw_addr  = cmd_addr_r[p];
        aw_left  = cmd_left_r[p];
        aw_beats = burst_beats[p];
        aw_last  = burst_last[p];
        aw_slot  = rq_wr_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      id_port_r[id_pick] <= aw_port;
      id_slot_r[id_pick] <= aw_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r      <= 1'b0;
      lock_port_r <= '0;
    end else if (aw_take) begin
      lock_r      <= !aw_last;
      lock_port_r <= aw_port;
    end
  end

  // ==========================================================================
  // Write data order and beat forwarding
  // ==========================================================================

  logic [QUEUE_DEPTH-1:0][  PORT_W-1:0] wq_port_r;
  logic [QUEUE_DEPTH-1:0][CNT_BITS-1:0] wq_len_r;
  logic [QUEUE_DEPTH-1:0]               wq_last_r;
  logic [    QUEUE_W-1:0]               wq_wr_r;
  logic [    QUEUE_W-1:0]               wq_rd_r;
  logic [     PORT_W-1:0]               w_port;
  logic [   CNT_BITS-1:0]               w_len;
  logic [   CNT_BITS-1:0]               w_cnt_r;
  logic                                 w_end;
  logic                                 beat_take;
  logic [ WOUT_DEPTH-1:0][  DATA_W-1:0] wout_data_r;
  logic [ WOUT_DEPTH-1:0][  STRB_W-1:0] wout_strb_r;
  logic [ WOUT_DEPTH-1:0]               wout_last_r;
  logic                                 wout_wr_r;
  logic                                 wout_rd_r;
  logic [            1:0]               wout_count_r;
  logic                                 wout_pop;

  logic [     PORT_W-1:0]               aw_port_r;
  logic [   CNT_BITS-1:0]               aw_len_r;
  logic                                 aw_last_r;
  logic                                 aw_fire;

  // A burst joins the data order at its address handshake, so no W beat
  // reaches the bus ahead of its address.
  assign aw_fire = o_awvalid && i_awready;

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_port_r <= aw_port;
      aw_len_r  <= CNT_BITS'(aw_beats - 1'b1);
      aw_last_r <= aw_last;
    end
    if (aw_fire) begin
      wq_port_r[wq_wr_r] <= aw_port_r;
      wq_len_r[wq_wr_r]  <= aw_len_r;
      wq_last_r[wq_wr_r] <= aw_last_r;
    end
  end

  assign w_port = wq_port_r[wq_rd_r];
  assign w_len  = wq_len_r[wq_rd_r];
  assign w_end  = w_cnt_r == w_len;

  wr_beat_t w_beat;

  always_comb begin
    w_beat = '0;
    for (int p = 0; p < WR_PORTS; p++) begin
      if (w_port == PORT_W'(p)) begin
        w_beat = i_wr_beat[p];
      end
    end
  end

  always_comb begin
    o_wr_beat_ready = '0;
    if (wq_count_r != '0 && wout_count_r < 2'(WOUT_DEPTH) && i_rst_n) begin
      o_wr_beat_ready[w_port] = 1'b1;
    end
  end

  assign beat_take = |(o_wr_beat_ready & i_wr_beat_valid);
  assign wout_pop  = o_wvalid && i_wready;

  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      wout_data_r[wout_wr_r] <= w_beat.data;
      wout_strb_r[wout_wr_r] <= w_beat.strb;
      wout_last_r[wout_wr_r] <= w_end;
    end
  end

  assign o_wvalid = (wout_count_r != '0) && i_rst_n;
  assign o_wdata  = wout_data_r[wout_rd_r];
  assign o_wstrb  = wout_strb_r[wout_rd_r];
  assign o_wlast  = wout_last_r[wout_rd_r];

  // ==========================================================================
  // Write responses
  // ==========================================================================

  logic                b_valid_r;
  logic [    ID_W-1:0] b_id_r;
  logic                b_err_r;
  logic [  PORT_W-1:0] b_port;
  logic [ QUEUE_W-1:0] b_slot;
  logic [  PORT_W-1:0] rsp_port;
  logic                rsp_take;
  logic                rsp_entry_err;
  logic [WR_PORTS-1:0] rsp_valid_r;
  logic [WR_PORTS-1:0] rsp_valid_nxt;
  logic                rsp_err_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    b_id_r  <= i_bid[ID_W-1:0];
    b_err_r <= i_bresp[1];
  end

  assign b_port   = id_port_r[b_id_r];
  assign b_slot   = id_slot_r[b_id_r];
  assign rsp_take = |rq_head_done;

  logic [QUEUE_W-1:0] rsp_slot;
  logic               rsp_entry_last;
  logic               rsp_cmd_err;

  always_comb begin
    rsp_slot       = '0;
    rsp_entry_err  = 1'b0;
    rsp_entry_last = 1'b0;
    rsp_cmd_err    = 1'b0;
    for (int p = 0; p < WR_PORTS; p++) begin
      if (rsp_port == PORT_W'(p)) begin
        rsp_slot       = rq_rd_r[p];
        rsp_entry_err  = rq_err_r[p][rq_rd_r[p]];
        rsp_entry_last = rq_last_r[p][rq_rd_r[p]];
        rsp_cmd_err    = cmd_err_r[p];
      end
    end
  end

  pen_axi_arb #(
      .N(WR_PORTS)
  ) u_rsp_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (rq_head_done),
      .i_take (rsp_take),
      .o_index(rsp_port)
  );

  // ==========================================================================
  // State update
  // ==========================================================================

  logic                awvalid_nxt;
  logic [AXI_ID_W-1:0] awid_nxt;
  logic [  ADDR_W-1:0] awaddr_nxt;
  logic [         7:0] awlen_nxt;

  assign o_wr_req_ready = ~cmd_busy_r & {WR_PORTS{i_rst_n}};

  always_comb begin
    cmd_busy_nxt  = cmd_busy_r;
    cmd_addr_nxt  = cmd_addr_r;
    cmd_left_nxt  = cmd_left_r;
    id_free_nxt   = id_free_r;
    awvalid_nxt   = o_awvalid;
    awid_nxt      = o_awid;
    awaddr_nxt    = o_awaddr;
    awlen_nxt     = o_awlen;
    rq_done_nxt   = rq_done_r;
    rq_err_nxt    = rq_err_r;
    rq_last_nxt   = rq_last_r;
    rq_wr_nxt     = rq_wr_r;
    rq_rd_nxt     = rq_rd_r;
    cmd_err_nxt   = cmd_err_r;
    rsp_valid_nxt = '0;
    rsp_err_nxt   = o_wr_rsp.bus_error;

    // command intake
    for (int p = 0; p < WR_PORTS; p++) begin
      if (i_wr_req_valid[p] && o_wr_req_ready[p]) begin
        cmd_busy_nxt[p] = 1'b1;
        cmd_addr_nxt[p] = i_wr_req[p].addr[ADDR_W-1:BEAT_SHIFT];
        cmd_left_nxt[p] = i_wr_req[p].beats;
      end
    end

    // burst address issue
    if (o_awvalid && i_awready) begin
      awvalid_nxt = 1'b0;
    end
    if (aw_take) begin
      awvalid_nxt = 1'b1;
      awid_nxt = AXI_ID_W'(id_pick);
      awaddr_nxt = {aw_addr, BEAT_SHIFT'(0)};
      awlen_nxt = 8'(aw_beats - 1'b1);
      id_free_nxt[id_pick] = 1'b0;
      cmd_addr_nxt[aw_port] = {aw_addr[BEAT_ADDR_W-1:PAGE_W] + 1'b1, PAGE_W'(0)};
      cmd_left_nxt[aw_port] = aw_left - aw_beats;
      rq_done_nxt[aw_port][aw_slot] = 1'b0;
      rq_err_nxt[aw_port][aw_slot] = 1'b0;
      rq_last_nxt[aw_port][aw_slot] = aw_last;
      rq_wr_nxt[aw_port] = aw_slot + 1'b1;
      if (aw_last) begin
        cmd_busy_nxt[aw_port] = 1'b0;
      end
    end

    // write response, ID released at once
    if (b_valid_r) begin
      id_free_nxt[b_id_r]         = 1'b1;
      rq_done_nxt[b_port][b_slot] = 1'b1;
      rq_err_nxt[b_port][b_slot]  = b_err_r;
    end

    // command response once every burst is answered
    if (rsp_take) begin
      rq_rd_nxt[rsp_port] = rsp_slot + 1'b1;
      if (rsp_entry_last) begin
        rsp_valid_nxt[rsp_port] = 1'b1;
        rsp_err_nxt             = rsp_cmd_err | rsp_entry_err;
        cmd_err_nxt[rsp_port]   = 1'b0;
      end else begin
        cmd_err_nxt[rsp_port] = rsp_cmd_err | rsp_entry_err;
      end
    end

    for (int p = 0; p < WR_PORTS; p++) begin
      rq_count_nxt[p] = rq_count_r[p]
                      + (QUEUE_W + 1)'(aw_take && (aw_port == PORT_W'(p)))
                      - (QUEUE_W + 1)'(rsp_take && (rsp_port == PORT_W'(p)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_busy_r         <= '0;
      cmd_addr_r         <= '0;
      cmd_left_r         <= '0;
      id_free_r          <= '1;
      o_awvalid          <= 1'b0;
      o_awid             <= '0;
      o_awaddr           <= '0;
      o_awlen            <= '0;
      rq_done_r          <= '0;
      rq_err_r           <= '0;
      rq_last_r          <= '0;
      rq_wr_r            <= '0;
      rq_rd_r            <= '0;
      rq_count_r         <= '0;
      cmd_err_r          <= '0;
      rsp_valid_r        <= '0;
      o_wr_rsp.bus_error <= 1'b0;
    end else begin
      cmd_busy_r         <= cmd_busy_nxt;
      cmd_addr_r         <= cmd_addr_nxt;
      cmd_left_r         <= cmd_left_nxt;
      id_free_r          <= id_free_nxt;
      o_awvalid          <= awvalid_nxt;
      o_awid             <= awid_nxt;
      o_awaddr           <= awaddr_nxt;
      o_awlen            <= awlen_nxt;
      rq_done_r          <= rq_done_nxt;
      rq_err_r           <= rq_err_nxt;
      rq_last_r          <= rq_last_nxt;
      rq_wr_r            <= rq_wr_nxt;
      rq_rd_r            <= rq_rd_nxt;
      rq_count_r         <= rq_count_nxt;
      cmd_err_r          <= cmd_err_nxt;
      rsp_valid_r        <= rsp_valid_nxt;
      o_wr_rsp.bus_error <= rsp_err_nxt;
    end
  end

  // Data queues
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_wr_r      <= '0;
      wq_rd_r      <= '0;
      wq_count_r   <= '0;
      w_cnt_r      <= '0;
      wout_wr_r    <= 1'b0;
      wout_rd_r    <= 1'b0;
      wout_count_r <= '0;
    end else begin
      wq_wr_r    <= wq_wr_r + QUEUE_W'(aw_fire);
      wq_rd_r    <= wq_rd_r + QUEUE_W'(beat_take && w_end);
      wq_count_r <= wq_count_r + (QUEUE_W + 1)'(aw_fire) - (QUEUE_W + 1)'(beat_take && w_end);
      if (beat_take) begin
        w_cnt_r <= w_end ? '0 : w_cnt_r + 1'b1;
      end
      wout_wr_r    <= wout_wr_r ^ beat_take;
      wout_rd_r    <= wout_rd_r ^ wout_pop;
      wout_count_r <= wout_count_r + 2'(beat_take) - 2'(wout_pop);
    end
  end

  assign o_wr_rsp_valid = rsp_valid_r & {WR_PORTS{i_rst_n}};
  assign o_err = b_valid_r && b_err_r;
  assign o_busy = (|cmd_busy_r) || o_awvalid || !(&id_free_r) || (wq_count_r != '0)
               || (wout_count_r != '0) || (|rq_count_r) || b_valid_r || (|rsp_valid_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar p = 0; p < WR_PORTS; p++) begin : g_port_checks
    a_cmd_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_req_valid[p] && o_wr_req_ready[p])
      |-> (i_wr_req[p].beats != '0 && i_wr_req[p].beats <= LEN_W'(WR_BURST_MAX)));

    a_cmd_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_req_valid[p] && o_wr_req_ready[p])
      |-> i_wr_req[p].addr[BEAT_SHIFT-1:0] == '0);

    a_rq_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rq_count_r[p] <= (QUEUE_W + 1)'(QUEUE_DEPTH));
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_awvalid && !i_awready) |=> (o_awvalid && $stable(
      {o_awid, o_awaddr, o_awlen}
  )));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wvalid && !i_wready) |=> (o_wvalid && $stable(
      {o_wdata, o_wstrb, o_wlast}
  )));

  a_aw_burst_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid |-> o_awlen < 8'(WR_BURST_MAX));

  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid |-> ({1'b0, o_awaddr[11:BEAT_SHIFT]} + 9'(o_awlen)) < 9'(PAGE_BEATS));

  a_aw_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_awvalid |-> o_awid < AXI_ID_W'(IDS));

  a_alloc_free_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_take |-> id_free_r[id_pick]);

  a_b_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> i_bid < AXI_ID_W'(IDS));

  a_b_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> !id_free_r[b_id_r]);

  a_wq_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wq_count_r <= (QUEUE_W + 1)'(QUEUE_DEPTH));

  a_wout_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wout_count_r <= 2'(WOUT_DEPTH));

  a_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_take |-> w_beat.last == (w_end && wq_last_r[wq_rd_r]));

  a_rsp_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wr_rsp_valid));

  a_aw_id_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_awvalid || !id_free_r[o_awid[ID_W-1:0]]);

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !beat_take || wq_count_r != '0);

  a_next_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_take && !aw_last
    |-> aw_addr + BEAT_ADDR_W'(aw_beats)
        == {aw_addr[BEAT_ADDR_W-1:PAGE_W] + 1'b1, PAGE_W'(0)});

  a_lock_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lock_r || cmd_busy_r[lock_port_r]);

  a_grant_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_take && lock_r |-> aw_port == lock_port_r);

  // Commands passed over while a port waits with room for a burst
  logic [WR_PORTS-1:0]           aw_waiting;
  logic [WR_PORTS-1:0][PORT_W:0] passed_r;

  assign aw_waiting = cmd_busy_r & rq_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int p = 0; p < WR_PORTS; p++) begin
        if (!aw_waiting[p] || (aw_take && aw_port == PORT_W'(p))) begin
          passed_r[p] <= '0;
        end else if (aw_take && !lock_r) begin
          passed_r[p] <= passed_r[p] + 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < WR_PORTS; p++) begin : g_fair
    a_round_robin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      passed_r[p] <= (PORT_W + 1)'(WR_PORTS - 1));
  end

  a_rsp_has_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rsp_take || rq_count_r[rsp_port] != '0);

endmodule
