// ============================================================================
// pen_peel.sv : binary structure phase, peeling decoder
// ============================================================================

module pen_peel
  import pen_pkg::*;
  import pen_peel_pkg::*;
#(
    parameter int unsigned SEGS    = SEG_MAX,
    parameter int unsigned CHKS    = CHK_MAX,
    parameter int unsigned RECORDS = RECORD_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // job control
    // verilator lint_off UNUSEDSIGNAL
    // The job word also carries the data-phase fields of other units.
    input  job_t      i_job,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      i_start,
    output logic      o_done,
    output peel_sum_t o_sum,

    // erasure bitmap read
    output logic    o_rd_req_valid,
    output rd_req_t o_rd_req,
    input  logic    i_rd_req_ready,
    input  logic    i_rd_rsp_valid,
    input  rd_rsp_t i_rd_rsp,
    output logic    o_rd_rsp_ready,

    // segments that failed their CRC in the data phase
    input logic             i_crc_fail_valid,
    input logic [IDX_W-1:0] i_crc_fail_seg,

    // column list lookups
    output logic    o_col_req_valid,
    output lk_req_t o_col_req,
    input  logic    i_col_req_ready,
    input  logic    i_col_rsp_valid,
    input  lk_rsp_t i_col_rsp,
    output logic    o_col_rsp_ready,

    // record and variable state reads of the data phase
    input  logic                i_rec_req_valid,
    input  logic    [REC_W-1:0] i_rec_req,
    output logic                o_rec_req_ready,
    output logic                o_rec_rsp_valid,
    output rec_t                o_rec_rsp,
    output logic                o_rec_rsp_ecc,
    input  logic                i_var_req_valid,
    input  logic    [IDX_W-1:0] i_var_req,
    output logic                o_var_req_ready,
    output logic                o_var_rsp_valid,
    output vstate_t             o_var_rsp,
    output logic                o_var_rsp_ecc,

    output logic [ECC_CNT_W-1:0] o_ecc_ce,
    output logic [ECC_CNT_W-1:0] o_ecc_ue
);

  localparam int unsigned TAG_DEPTH = 4;
  localparam int unsigned TAG_CNT_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned BEAT_W = $clog2(DATA_W);
  localparam int unsigned TAG_BITS = $bits(lk_tag_t);
  localparam int unsigned FAIL_DEPTH = 4;
  localparam int unsigned SEG_W = (SEGS > 1) ? $clog2(SEGS) : 1;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // sequencing
  peel_state_e                 state_r;
  peel_state_e                 state_nxt;
  logic                        flush;
  logic                        decode;
  logic                        err;
  logic                        bus_err_r;
  logic                        bus_err_nxt;
  logic                        ecc_err_r;
  logic                        ecc_err_nxt;
  logic                        done_r;
  logic                        done_nxt;
  logic                        stalled_r;
  logic                        stalled_nxt;
  logic                        intake_idle;
  logic                        peel_idle;
  logic                        drain_idle;

  // check clear
  logic                        clr_busy_r;
  logic                        clr_busy_nxt;
  logic        [    CNT_W-1:0] clr_index_r;
  logic        [    CNT_W-1:0] clr_index_nxt;

  // erasure bitmap read and intake
  logic                        rd_req_valid_r;
  logic                        rd_req_valid_nxt;
  logic                        rd_pending_r;
  logic                        rd_pending_nxt;
  logic                        rd_beat_take;
  logic        [      CNT_W:0] bitmap_beats;
  logic                        beat_valid_r;
  logic                        beat_valid_nxt;
  logic        [   DATA_W-1:0] beat_r;
  logic        [    CNT_W-1:0] var_index_r;
  logic        [    CNT_W-1:0] var_index_nxt;
  logic        [    CNT_W-1:0] erased_r;
  logic        [    CNT_W-1:0] erased_nxt;
  logic                        var_erased;
  logic                        intake_go;
  logic                        intake_last_bit;
  vstate_t                     init_state;

  // failed-segment store
  logic                        fail_read;
  logic                        fail_issue;
  logic        [    CNT_W-1:0] fail_index_r;
  logic        [    CNT_W-1:0] fail_index_nxt;
  logic        [TAG_CNT_W-1:0] fail_pend_r;
  logic        [TAG_CNT_W-1:0] fail_pend_nxt;
  logic                        fail_ram_req;
  logic                        fail_ram_we;
  logic        [    SEG_W-1:0] fail_ram_addr;
  logic                        fail_ram_wdata;
  logic                        fail_ram_rvalid;
  logic                        fail_ram_rdata;
  logic                        fail_ram_ce;
  logic                        fail_ram_ue;
  logic                        fail_valid;
  logic                        fail_head;
  logic        [TAG_CNT_W-1:0] fail_free;
  logic                        fail_ce;
  logic                        fail_ue;

  // column lookups
  logic                        col_req_valid_r;
  logic                        col_req_valid_nxt;
  lk_req_t                     col_req_r;
  lk_req_t                     col_req_nxt;
  logic                        col_load_ok;
  logic                        col_load;
  lk_tag_t                     tag_in;
  logic                        tag_valid;
  lk_tag_t                     tag_head;
  logic        [TAG_CNT_W-1:0] tag_free;
  logic                        tag_pop;
  logic                        col_skip;
  logic                        col_take;

  // check pipeline
  logic                        chk_clr_valid;
  logic                        chk_scan_valid;
  logic                        chk_scan_ready;
  logic        [    CNT_W-1:0] scan_index_r;
  logic        [    CNT_W-1:0] scan_index_nxt;
  logic                        chk_edge_valid;
  chk_edge_t                   chk_edge;
  logic                        chk_edge_ready;
  logic                        chk_push_valid;
  rec_t                        chk_push;
  logic                        chk_busy;
  logic                        chk_ce;
  logic                        chk_ue;

  // variable pipeline
  logic                        var_init_valid;
  logic                        var_res_ready;
  logic                        var_new_valid;
  rec_t                        var_new;
  logic        [      REC_W:0] rec_len;
  logic                        var_busy;
  logic                        var_ce;
  logic                        var_ue;
  logic                        var_err;

  // ripple queue
  logic                        push_room;
  logic                        pop_valid;
  rec_t                        pop_head;
  logic                        new_room;
  logic                        lk_valid;
  rec_t                        lk_head;
  logic                        lk_pop;
  logic                        queue_empty;
  logic                        queue_read_idle;
  logic                        queue_ce;
  logic                        queue_ue;
  logic                        queue_err;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  assign flush = i_start && (state_r == ST_IDLE);
  assign decode = (i_job.opcode == OPC_DECODE);
  assign err = bus_err_r || ecc_err_r;

  assign intake_idle = (var_index_r == i_job.n) && !clr_busy_r && !col_req_valid_r
                       && !tag_valid && !chk_busy && !rd_req_valid_r && !rd_pending_r
                       && !beat_valid_r;

  assign peel_idle = queue_empty && !chk_busy && !var_busy && !col_req_valid_r && !tag_valid;

  assign drain_idle = !rd_req_valid_r && !rd_pending_r && !col_req_valid_r && !tag_valid
                      && !chk_busy && !var_busy && queue_read_idle && (fail_pend_r == '0);

  always_comb begin
    state_nxt   = state_r;
    done_nxt    = 1'b0;
    stalled_nxt = stalled_r;
    unique case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt   = ST_INTAKE;
          stalled_nxt = 1'b0;
        end
      end
      ST_INTAKE: begin
        if (err) begin
          state_nxt = ST_DRAIN;
        end else if (intake_idle) begin
          state_nxt = ST_SCAN;
        end
      end
      ST_SCAN: begin
        if (err) begin
          state_nxt = ST_DRAIN;
        end else if ((scan_index_r == i_job.m) && !chk_busy) begin
          state_nxt = ST_PEEL;
        end
      end
      ST_PEEL: begin
        if (err) begin
          state_nxt = ST_DRAIN;
        end else if (peel_idle) begin
          state_nxt   = ST_IDLE;
          done_nxt    = 1'b1;
          stalled_nxt = (rec_len[CNT_W-1:0] != erased_r);
        end
      end
      ST_DRAIN: begin
        if (drain_idle) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  // Errors are only taken while a job runs, so a data-phase read cannot fail
  // the next job.
  always_comb begin
    bus_err_nxt = bus_err_r;
    ecc_err_nxt = ecc_err_r;
    if (flush) begin
      bus_err_nxt = 1'b0;
      ecc_err_nxt = 1'b0;
    end else if (state_r != ST_IDLE) begin
      if (rd_beat_take && i_rd_rsp.bus_error) begin
        bus_err_nxt = 1'b1;
      end
      if ((rd_beat_take && i_rd_rsp.ecc_error)
          || (i_col_rsp_valid && o_col_rsp_ready && i_col_rsp.ecc_error)
          || chk_ue || var_err || queue_err || fail_ue) begin
        ecc_err_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      done_r    <= 1'b0;
      stalled_r <= 1'b0;
      bus_err_r <= 1'b0;
      ecc_err_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      done_r    <= done_nxt;
      stalled_r <= stalled_nxt;
      bus_err_r <= bus_err_nxt;
      ecc_err_r <= ecc_err_nxt;
    end
  end

  // ==========================================================================
  // Check clear
  // ==========================================================================

  assign chk_clr_valid = clr_busy_r && !err;

  always_comb begin
    clr_busy_nxt  = clr_busy_r;
    clr_index_nxt = clr_index_r;
    if (flush) begin
      clr_busy_nxt  = 1'b1;
      clr_index_nxt = '0;
    end else if (clr_busy_r) begin
      clr_index_nxt = clr_index_r + 1'b1;
      if (err || (clr_index_r == i_job.m - 1'b1)) begin
        clr_busy_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clr_busy_r  <= 1'b0;
      clr_index_r <= '0;
    end else begin
      clr_busy_r  <= clr_busy_nxt;
      clr_index_r <= clr_index_nxt;
    end
  end

  // ==========================================================================
  // Erasure bitmap read
  // ==========================================================================

  assign o_rd_req_valid = rd_req_valid_r && i_rst_n;
  assign bitmap_beats   = (CNT_W + 1)'(i_job.n) + (CNT_W + 1)'(DATA_W - 1);
  assign o_rd_req       = '{addr: i_job.erasure_addr, beats: BEATS_W'(bitmap_beats >> BEAT_W)};

  // Beats after an error are taken and dropped until the command ends.
  assign o_rd_rsp_ready = rd_pending_r && (err || !beat_valid_r) && i_rst_n;
  assign rd_beat_take   = i_rd_rsp_valid && o_rd_rsp_ready;

  always_comb begin
    rd_req_valid_nxt = rd_req_valid_r;
    rd_pending_nxt   = rd_pending_r;
    if (flush) begin
      rd_req_valid_nxt = decode;
    end else begin
      if (rd_req_valid_r && i_rd_req_ready) begin
        rd_req_valid_nxt = 1'b0;
        rd_pending_nxt   = 1'b1;
      end
      if (rd_beat_take && i_rd_rsp.last) begin
        rd_pending_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_valid_r <= 1'b0;
      rd_pending_r   <= 1'b0;
    end else begin
      rd_req_valid_r <= rd_req_valid_nxt;
      rd_pending_r   <= rd_pending_nxt;
    end
  end

  // ==========================================================================
  // Intake
  // ==========================================================================

  assign var_erased = (decode ? beat_r[var_index_r[BEAT_W-1:0]] : (var_index_r >= i_job.k))
                      || (fail_read && fail_head);

  assign intake_last_bit = (var_index_r[BEAT_W-1:0] == '1) || (var_index_r == i_job.n - 1'b1);

  assign intake_go = (state_r == ST_INTAKE) && !err && (var_index_r != i_job.n)
                     && (!decode || beat_valid_r) && (!fail_read || fail_valid)
                     && (!var_erased || col_load_ok);

  always_comb begin
    init_state         = '0;
    init_state.erased  = var_erased;
    init_state.ordinal = var_erased ? ORD_W'(erased_r) : '0;
  end

  assign var_init_valid = intake_go;

  always_comb begin
    beat_valid_nxt = beat_valid_r;
    var_index_nxt  = var_index_r;
    erased_nxt     = erased_r;
    if (flush) begin
      beat_valid_nxt = 1'b0;
      var_index_nxt  = '0;
      erased_nxt     = '0;
    end else begin
      if (rd_beat_take && !err) begin
        beat_valid_nxt = 1'b1;
      end
      if (intake_go) begin
        var_index_nxt = var_index_r + 1'b1;
        if (var_erased) begin
          erased_nxt = erased_r + 1'b1;
        end
        if (decode && intake_last_bit) begin
          beat_valid_nxt = 1'b0;
        end
      end
      if (err) begin
        beat_valid_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      var_index_r  <= '0;
      erased_r     <= '0;
    end else begin
      beat_valid_r <= beat_valid_nxt;
      var_index_r  <= var_index_nxt;
      erased_r     <= erased_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_beat_take) begin
      beat_r <= i_rd_rsp.data;
    end
  end

  // ==========================================================================
  // Failed-segment store
  // ==========================================================================

  // One bit a segment, set by the data phase. The intake of the first attempt
  // clears every bit of the job, and later intakes read them ahead of the
  // variable walk through a short FIFO.
  assign fail_read = i_job.crc_erase;

  assign fail_issue = (state_r == ST_INTAKE) && fail_read && !err && !i_crc_fail_valid
                      && (fail_index_r != i_job.n) && (fail_free > fail_pend_r);

  always_comb begin
    fail_index_nxt = fail_index_r;
    fail_pend_nxt  = fail_pend_r + TAG_CNT_W'(fail_issue) - TAG_CNT_W'(fail_ram_rvalid);
    if (flush) begin
      fail_index_nxt = '0;
    end else if (fail_issue) begin
      fail_index_nxt = fail_index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_index_r <= '0;
      fail_pend_r  <= '0;
    end else begin
      fail_index_r <= fail_index_nxt;
      fail_pend_r  <= fail_pend_nxt;
    end
  end

  always_comb begin
    fail_ram_req   = 1'b0;
    fail_ram_we    = 1'b0;
    fail_ram_addr  = SEG_W'(fail_index_r);
    fail_ram_wdata = 1'b0;
    if (i_crc_fail_valid) begin
      fail_ram_req   = 1'b1;
      fail_ram_we    = 1'b1;
      fail_ram_addr  = SEG_W'(i_crc_fail_seg);
      fail_ram_wdata = 1'b1;
    end else if (intake_go && !fail_read) begin
      fail_ram_req  = 1'b1;
      fail_ram_we   = 1'b1;
      fail_ram_addr = SEG_W'(var_index_r);
    end else if (fail_issue) begin
      fail_ram_req = 1'b1;
    end
  end

  pen_ecc_sp #(
      .DEPTH(SEGS),
      .WIDTH(1)
  ) u_fail_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (fail_ram_req),
      .i_we    (fail_ram_we),
      .i_addr  (fail_ram_addr),
      .i_wdata (fail_ram_wdata),
      .o_rvalid(fail_ram_rvalid),
      .o_rdata (fail_ram_rdata),
      .o_ce    (fail_ram_ce),
      .o_ue    (fail_ram_ue)
  );

  assign fail_ce = fail_ram_rvalid && fail_ram_ce;
  assign fail_ue = fail_ram_rvalid && fail_ram_ue;

  pen_peel_fifo #(
      .WIDTH(1),
      .DEPTH(FAIL_DEPTH)
  ) u_fail_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_push (fail_ram_rvalid),
      .i_data (fail_ram_rdata),
      .i_pop  (intake_go && fail_read),
      .o_valid(fail_valid),
      .o_data (fail_head),
      .o_free (fail_free)
  );

  // ==========================================================================
  // Column lookups
  // ==========================================================================

  assign col_load_ok = (!col_req_valid_r || i_col_req_ready) && (tag_free != '0) && !err;
  assign lk_pop      = (state_r == ST_PEEL) && lk_valid && col_load_ok;
  assign col_load    = (intake_go && var_erased) || lk_pop;

  always_comb begin
    col_req_valid_nxt = col_req_valid_r;
    col_req_nxt       = col_req_r;
    tag_in            = '0;
    if (lk_pop) begin
      tag_in.var_index = lk_head.var_index;
      tag_in.skip_chk  = lk_head.chk_index;
      tag_in.peel      = 1'b1;
    end else begin
      tag_in.var_index = IDX_W'(var_index_r);
    end
    if (col_load) begin
      col_req_valid_nxt = 1'b1;
      col_req_nxt       = '{slot: i_job.profile, index: tag_in.var_index};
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

  pen_peel_fifo #(
      .WIDTH(TAG_BITS),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_push (col_load),
      .i_data (tag_in),
      .i_pop  (tag_pop),
      .o_valid(tag_valid),
      .o_data (tag_head),
      .o_free (tag_free)
  );

  // The resolving check is skipped without a pipeline slot. Empty lists,
  // flagged entries and everything after an error are taken at once.
  assign col_skip = tag_head.peel && (i_col_rsp.index == tag_head.skip_chk);
  assign col_take = err || i_col_rsp.empty || i_col_rsp.ecc_error || col_skip;

  assign chk_edge_valid = i_col_rsp_valid && !col_take;
  assign chk_edge = '{
          op: (tag_head.peel ? CHK_OP_DEC : CHK_OP_INC),
          chk_index: i_col_rsp.index,
          var_index: tag_head.var_index
      };

  assign o_col_rsp_ready = (col_take || chk_edge_ready) && i_rst_n;
  assign tag_pop = i_col_rsp_valid && o_col_rsp_ready && (i_col_rsp.last || i_col_rsp.empty);

  // ==========================================================================
  // Check state
  // ==========================================================================

  assign chk_scan_valid = (state_r == ST_SCAN) && !err && (scan_index_r != i_job.m);

  always_comb begin
    scan_index_nxt = scan_index_r;
    if (flush) begin
      scan_index_nxt = '0;
    end else if (chk_scan_valid && chk_scan_ready) begin
      scan_index_nxt = scan_index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_index_r <= '0;
    end else begin
      scan_index_r <= scan_index_nxt;
    end
  end

  pen_peel_chk #(
      .CHKS(CHKS)
  ) u_chk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
      .i_clr_valid (chk_clr_valid),
      .i_clr_index (IDX_W'(clr_index_r)),
      .i_scan_valid(chk_scan_valid),
      .i_scan_index(IDX_W'(scan_index_r)),
      .o_scan_ready(chk_scan_ready),
      .i_edge_valid(chk_edge_valid),
      .i_edge      (chk_edge),
      .o_edge_ready(chk_edge_ready),
      .i_push_room (push_room),
      .o_push_valid(chk_push_valid),
      .o_push      (chk_push),
      .o_busy      (chk_busy),
      .o_ce        (chk_ce),
      .o_ue        (chk_ue)
  );

  // ==========================================================================
  // Variable state
  // ==========================================================================

  pen_peel_var #(
      .SEGS(SEGS)
  ) u_var (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_init_valid   (var_init_valid),
      .i_init_index   (IDX_W'(var_index_r)),
      .i_init_state   (init_state),
      .i_res_valid    (pop_valid && !err),
      .i_res          (pop_head),
      .o_res_ready    (var_res_ready),
      .i_room         (new_room),
      .o_new_valid    (var_new_valid),
      .o_new          (var_new),
      .o_rec_len      (rec_len),
      .i_ext_valid    (i_var_req_valid && o_var_req_ready),
      .i_ext_index    (i_var_req),
      .o_ext_rsp_valid(o_var_rsp_valid),
      .o_ext_rsp      (o_var_rsp),
      .o_ext_rsp_ecc  (o_var_rsp_ecc),
      .o_busy         (var_busy),
      .o_ce           (var_ce),
      .o_ue           (var_ue),
      .o_err          (var_err)
  );

  assign o_var_req_ready = (state_r == ST_IDLE) && i_rst_n;

  // ==========================================================================
  // Ripple queue and record RAM
  // ==========================================================================

  pen_peel_queue #(
      .RECORDS(RECORDS)
  ) u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_state        (state_r),
      .i_flush        (flush),
      .i_err          (err),
      .o_empty        (queue_empty),
      .o_read_idle    (queue_read_idle),
      .i_push_valid   (chk_push_valid),
      .i_push         (chk_push),
      .o_push_room    (push_room),
      .o_pop_valid    (pop_valid),
      .o_pop          (pop_head),
      .i_pop_ready    (var_res_ready),
      .i_new_valid    (var_new_valid),
      .i_new          (var_new),
      .o_new_room     (new_room),
      .o_lk_valid     (lk_valid),
      .o_lk           (lk_head),
      .i_lk_pop       (lk_pop),
      .i_rec_req_valid(i_rec_req_valid),
      .i_rec_req      (i_rec_req),
      .o_rec_req_ready(o_rec_req_ready),
      .o_rec_rsp_valid(o_rec_rsp_valid),
      .o_rec_rsp      (o_rec_rsp),
      .o_rec_rsp_ecc  (o_rec_rsp_ecc),
      .o_ce           (queue_ce),
      .o_ue           (queue_ue),
      .o_err          (queue_err)
  );

  // ==========================================================================
  // Result and SEC-DED events
  // ==========================================================================

  assign o_done = done_r && i_rst_n;

  always_comb begin
    o_sum              = '0;
    o_sum.erased       = erased_r;
    o_sum.resolved     = rec_len[CNT_W-1:0];
    o_sum.rec_len      = rec_len;
    o_sum.rec_first    = rec_len;
    o_sum.cap_erasures = (erased_r > CNT_W'(ERASED_MAX));
    o_sum.stalled      = stalled_r;
    o_sum.bus_error    = bus_err_r;
    o_sum.ecc_error    = ecc_err_r;
  end

  assign o_ecc_ce = ECC_CNT_W'(chk_ce) + ECC_CNT_W'(var_ce) + ECC_CNT_W'(queue_ce)
                    + ECC_CNT_W'(fail_ce);
  assign o_ecc_ue = ECC_CNT_W'(chk_ue) + ECC_CNT_W'(var_ue) + ECC_CNT_W'(queue_ue)
                    + ECC_CNT_W'(fail_ue);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_job_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> i_job.n <= CNT_W'(SEGS) && i_job.m <= CNT_W'(CHKS) && i_job.m != '0);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_col_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_req_valid && !i_col_req_ready |=> o_col_req_valid && $stable(
      o_col_req
  ));

  a_rd_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp_valid |-> rd_pending_r);

  a_col_rsp_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_rsp_valid |-> tag_valid);






  a_crc_fail_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crc_fail_valid |-> state_r == ST_IDLE);

  a_crc_fail_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_crc_fail_valid |-> CNT_W'(i_crc_fail_seg) < i_job.n);

  a_fail_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail_ram_rvalid |-> fail_free != '0);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_resolved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_len[CNT_W-1:0] <= erased_r);

  a_no_beat_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(err) |-> !beat_valid_r);

endmodule
