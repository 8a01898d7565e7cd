// ============================================================================
// pen_peel_intake.sv : erasure bitmap, failed segments and variable walk
// ============================================================================

module pen_peel_intake
  import pen_pkg::*;
#(
    parameter int unsigned SEGS = SEG_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // The job word also carries the fields of other steps and units.
    input job_t i_job,
    // verilator lint_on UNUSEDSIGNAL
    input logic i_flush,
    input logic i_run,
    input logic i_stop,
    input logic i_room,
    input logic i_erasures,

    // arrival bitmap beats of a RESUME from an ELIM image
    output logic              o_beat_valid,
    output logic [DATA_W-1:0] o_beat,
    input  logic              i_beat_take,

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

    // clears of a state load and reads of a RESUME
    input  logic             i_clear_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Reduced builds address fewer words than an index can name.
    input  logic [IDX_W-1:0] i_clear_seg,
    input  logic             i_probe_valid,
    input  logic [IDX_W-1:0] i_probe_seg,
    // verilator lint_on UNUSEDSIGNAL
    output logic             o_probe_bit,

    // variable state words of an ERASURES image
    output logic                o_var_rd_valid,
    output logic    [IDX_W-1:0] o_var_rd_index,
    // verilator lint_off UNUSEDSIGNAL
    // The intake keeps only the erased bit of an old word.
    input  vstate_t             i_var_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                i_var_rsp_ecc,
    output logic    [CNT_W-1:0] o_used,

    // variable walk
    output logic                o_go,
    output logic    [IDX_W-1:0] o_index,
    output logic                o_erased_bit,
    output vstate_t             o_state,
    output logic    [CNT_W-1:0] o_erased,
    output logic    [CNT_W-1:0] o_erased_source,
    output logic                o_done,
    output logic                o_drained,

    output logic o_bus_err,
    output logic o_ecc_err,
    output logic o_ce,
    output logic o_ue
);

  localparam int unsigned BEAT_W = $clog2(DATA_W);
  localparam int unsigned FAIL_DEPTH = 4;
  localparam int unsigned FAIL_CNT_W = $clog2(FAIL_DEPTH + 1);
  localparam int unsigned SEG_W = (SEGS > 1) ? $clog2(SEGS) : 1;
  localparam int unsigned OLD_DEPTH = 4;
  localparam int unsigned OLD_CNT_W = $clog2(OLD_DEPTH + 1);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                     decode;
  logic                     bitmap_read;
  logic                     bitmap_walk;

  // erasure bitmap read and walk
  logic                     rd_req_valid_r;
  logic                     rd_req_valid_nxt;
  logic                     rd_pending_r;
  logic                     rd_pending_nxt;
  logic                     rd_beat_take;
  logic    [       CNT_W:0] bitmap_beats;
  logic                     beat_valid_r;
  logic                     beat_valid_nxt;
  logic    [    DATA_W-1:0] beat_r;
  logic    [     CNT_W-1:0] var_index_r;
  logic    [     CNT_W-1:0] var_index_nxt;
  logic                     walk_left_r;
  logic                     source_r;
  logic    [     CNT_W-1:0] last_var_r;
  logic    [     CNT_W-1:0] last_source_r;
  logic    [     CNT_W-1:0] erased_r;
  logic    [     CNT_W-1:0] erased_nxt;
  logic    [     CNT_W-1:0] erased_source_r;
  logic    [     CNT_W-1:0] erased_source_nxt;
  logic                     erased_bit;
  logic                     intake_go;
  logic                     intake_last_bit;
  vstate_t                  init_state;

  // failed-segment store
  logic                     fail_read;
  logic                     fail_issue;
  logic    [     CNT_W-1:0] fail_index_r;
  logic    [     CNT_W-1:0] fail_index_nxt;
  logic    [FAIL_CNT_W-1:0] fail_pend_r;
  logic    [FAIL_CNT_W-1:0] fail_pend_nxt;
  logic                     fail_ram_req;
  logic                     fail_ram_we;
  logic    [     SEG_W-1:0] fail_ram_addr;
  logic                     fail_ram_wdata;
  logic                     fail_ram_rvalid;
  logic                     fail_ram_rdata;
  logic                     fail_ram_ce;
  logic                     fail_ram_ue;
  logic                     fail_valid;
  logic                     fail_head;
  logic    [FAIL_CNT_W-1:0] fail_free;
  logic                     fail_ce;
  logic                     fail_ue;
  logic                     probe_s1_r;
  logic                     probe_s2_r;

  // previous words of an ERASURES image
  logic                     phase_r;
  logic                     arrived;
  logic                     base_erased;
  logic                     old_issue;
  logic                     old_s1_r;
  logic                     old_s2_r;
  logic    [     CNT_W-1:0] old_index_r;
  logic                     old_valid;
  logic                     old_erased;
  logic    [ OLD_CNT_W-1:0] old_free;
  logic                     used_inc_r;
  logic    [     CNT_W-1:0] used_r;

  assign decode         = (i_job.opcode == OPC_DECODE);
  assign bitmap_read    = decode || (i_job.opcode == OPC_RESUME);
  assign bitmap_walk    = decode || i_erasures;

  // ==========================================================================
  // Erasure bitmap read
  // ==========================================================================

  assign o_rd_req_valid = rd_req_valid_r && i_rst_n;
  assign bitmap_beats   = (CNT_W + 1)'(i_job.n) + (CNT_W + 1)'(DATA_W - 1);
  assign o_rd_req       = '{addr: i_job.erasure_addr, beats: BEATS_W'(bitmap_beats >> BEAT_W)};

  // Beats after an error or abort are taken and dropped until the command ends.
  assign o_rd_rsp_ready = rd_pending_r && (i_stop || !beat_valid_r) && i_rst_n;
  assign rd_beat_take   = i_rd_rsp_valid && o_rd_rsp_ready;

  always_comb begin
    rd_req_valid_nxt = rd_req_valid_r;
    rd_pending_nxt   = rd_pending_r;
    if (i_flush) begin
      rd_req_valid_nxt = bitmap_read;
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

  // An ERASURES image keeps a segment erased unless it arrived.
  assign arrived = beat_r[var_index_r[BEAT_W-1:0]];

  always_comb begin
    if (decode) begin
      base_erased = arrived;
    end else if (i_erasures) begin
      base_erased = old_erased && !arrived;
    end else begin
      base_erased = !source_r;
    end
  end

  assign erased_bit = base_erased || (fail_read && fail_head);

  assign intake_last_bit = (var_index_r[BEAT_W-1:0] == '1) || (var_index_r == last_var_r);

  assign intake_go = i_run && !i_stop && walk_left_r
                     && (!bitmap_walk || beat_valid_r) && (!fail_read || fail_valid)
                     && (!i_erasures || (phase_r && old_valid))
                     && (!erased_bit || i_room);

  always_comb begin
    init_state         = '0;
    init_state.erased  = erased_bit;
    init_state.ordinal = erased_bit ? ORD_W'(erased_r) : '0;
  end


  always_comb begin
    beat_valid_nxt    = beat_valid_r;
    var_index_nxt     = var_index_r;
    erased_nxt        = erased_r;
    erased_source_nxt = erased_source_r;
    if (i_flush) begin
      beat_valid_nxt    = 1'b0;
      var_index_nxt     = '0;
      erased_nxt        = '0;
      erased_source_nxt = '0;
    end else begin
      if (rd_beat_take && !i_stop) begin
        beat_valid_nxt = 1'b1;
      end
      if (intake_go) begin
        var_index_nxt = var_index_r + 1'b1;
        if (erased_bit) begin
          erased_nxt = erased_r + 1'b1;
        end
        if (erased_bit && source_r) begin
          erased_source_nxt = erased_source_r + 1'b1;
        end
        if (bitmap_walk && intake_last_bit) begin
          beat_valid_nxt = 1'b0;
        end
      end
      if (i_beat_take) begin
        beat_valid_nxt = 1'b0;
      end
      if (i_stop) begin
        beat_valid_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r    <= 1'b0;
      var_index_r     <= '0;
      erased_r        <= '0;
      erased_source_r <= '0;
    end else begin
      beat_valid_r    <= beat_valid_nxt;
      var_index_r     <= var_index_nxt;
      erased_r        <= erased_nxt;
      erased_source_r <= erased_source_nxt;
    end
  end

  // The end of the walk and the end of the source segments are kept in
  // registers, so the counts of the job word do not reach the walk and the
  // lookups in the same cycle. The last indices are taken at the flush for
  // the same reason.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_left_r   <= 1'b0;
      source_r      <= 1'b0;
      last_var_r    <= '0;
      last_source_r <= '0;
    end else if (i_flush) begin
      walk_left_r   <= (i_job.n != '0);
      source_r      <= (i_job.k != '0);
      last_var_r    <= i_job.n - 1'b1;
      last_source_r <= i_job.k - 1'b1;
    end else if (intake_go) begin
      walk_left_r <= (var_index_r != last_var_r);
      source_r    <= source_r && (var_index_r != last_source_r);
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

  assign fail_issue = i_run && fail_read && !i_stop && !i_crc_fail_valid
                      && (fail_index_r != i_job.n) && (fail_free > fail_pend_r);

  always_comb begin
    fail_index_nxt = fail_index_r;
    fail_pend_nxt  = fail_pend_r + FAIL_CNT_W'(fail_issue)
                     - FAIL_CNT_W'(fail_ram_rvalid && !probe_s2_r);
    if (i_flush) begin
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
    end else if (i_clear_valid) begin
      fail_ram_req  = 1'b1;
      fail_ram_we   = 1'b1;
      fail_ram_addr = SEG_W'(i_clear_seg);
    end else if (intake_go && !fail_read) begin
      fail_ram_req  = 1'b1;
      fail_ram_we   = 1'b1;
      fail_ram_addr = SEG_W'(var_index_r);
    end else if (fail_issue) begin
      fail_ram_req = 1'b1;
    end else if (i_probe_valid) begin
      fail_ram_req  = 1'b1;
      fail_ram_addr = SEG_W'(i_probe_seg);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_s1_r <= 1'b0;
      probe_s2_r <= 1'b0;
    end else begin
      probe_s1_r <= i_probe_valid;
      probe_s2_r <= probe_s1_r;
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

  pen_fifo #(
      .WIDTH(1),
      .DEPTH(FAIL_DEPTH)
  ) u_fail_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (fail_ram_rvalid && !probe_s2_r),
      .i_data (fail_ram_rdata),
      .i_pop  (intake_go && fail_read),
      .o_valid(fail_valid),
      .o_data (fail_head),
      .o_empty(),
      .o_full (),
      .o_free (fail_free)
  );

  // ==========================================================================
  // Previous words of an ERASURES image
  // ==========================================================================

  // Reads of the old words issue in even cycles and the walk writes in odd
  // ones, two cycles a segment. A read returns two cycles later, so the read
  // and the write never meet on the RAM port.
  assign old_issue = i_run && i_erasures && !i_stop && !phase_r && (old_index_r != i_job.n)
                     && (old_free > OLD_CNT_W'(old_s1_r) + OLD_CNT_W'(old_s2_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= 1'b0;
      used_inc_r  <= 1'b0;
      old_s1_r    <= 1'b0;
      old_s2_r    <= 1'b0;
      old_index_r <= '0;
      used_r      <= '0;
    end else begin
      phase_r <= !i_flush && !phase_r;
      old_s1_r <= old_issue;
      old_s2_r <= old_s1_r;
      // The count is one cycle behind the walk, to keep the adder off the
      // path from the job word.
      used_inc_r <= !i_flush && intake_go && i_erasures && old_erased && arrived
                    && !(fail_read && fail_head);
      if (i_flush) begin
        old_index_r <= '0;
        used_r      <= '0;
      end else begin
        old_index_r <= old_index_r + CNT_W'(old_issue);
        used_r      <= used_r + CNT_W'(used_inc_r);
      end
    end
  end

  pen_fifo #(
      .WIDTH(1),
      .DEPTH(OLD_DEPTH)
  ) u_old_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (old_s2_r),
      .i_data (i_var_rsp.erased),
      .i_pop  (intake_go && i_erasures),
      .o_valid(old_valid),
      .o_data (old_erased),
      .o_empty(),
      .o_full (),
      .o_free (old_free)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_go = intake_go;
  assign o_index = IDX_W'(var_index_r);
  assign o_erased_bit = erased_bit;
  assign o_state = init_state;
  assign o_erased = erased_r;
  assign o_erased_source = erased_source_r;
  assign o_done = !walk_left_r && !rd_req_valid_r && !rd_pending_r && !beat_valid_r;
  assign o_drained = !rd_req_valid_r && !rd_pending_r && (fail_pend_r == '0) && !old_s1_r && !old_s2_r
                     && !probe_s1_r && !probe_s2_r;
  assign o_bus_err = rd_beat_take && i_rd_rsp.bus_error;
  assign o_ecc_err = (rd_beat_take && i_rd_rsp.ecc_error) || fail_ue || (old_s2_r && i_var_rsp_ecc);
  assign o_beat_valid = beat_valid_r;
  assign o_beat = beat_r;
  assign o_probe_bit = fail_ram_rdata;
  assign o_var_rd_valid = old_issue && i_rst_n;
  assign o_var_rd_index = IDX_W'(old_index_r);
  assign o_used = used_r;
  assign o_ce = fail_ce;
  assign o_ue = fail_ue;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_rd_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp_valid |-> rd_pending_r);

  a_crc_fail_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_crc_fail_valid |-> CNT_W'(i_crc_fail_seg) < i_job.n);

  a_fail_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fail_ram_rvalid && !probe_s2_r |-> fail_free != '0 && fail_pend_r != '0);

  a_walk_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run |-> walk_left_r == (var_index_r != i_job.n) && source_r == (var_index_r < i_job.k));

  a_source_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) erased_source_r <= erased_r);

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_valid |-> !i_crc_fail_valid && !i_run);

  a_probe_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_probe_valid |-> !i_crc_fail_valid && !i_clear_valid && !fail_issue && !intake_go);

  a_old_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) old_s2_r |-> old_free != '0);

  a_old_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) old_issue |-> !intake_go);

  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= var_index_r);

  a_no_beat_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_stop) |-> !beat_valid_r);

  a_last_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run |-> (last_var_r == i_job.n - 1'b1) && (last_source_r == i_job.k - 1'b1));

endmodule
