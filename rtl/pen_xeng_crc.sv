// ============================================================================
// pen_xeng_crc.sv : per-segment CRC-32 check of received segments
// ============================================================================

module pen_xeng_crc
  import pen_pkg::*;
#(
    parameter int unsigned SEGS = SEG_MAX,
    parameter int unsigned JOBS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // one job a FETCH with crc, then its payload beats and trailer beat
    input  logic                i_job_valid,
    input  logic [   IDX_W-1:0] i_job_seg,
    input  logic [STRIPE_W-1:0] i_job_stripe,
    input  logic [ BEATS_W-1:0] i_job_beats,
    input  logic                i_job_last,
    output logic                o_job_ready,
    input  logic                i_beat_valid,
    input  logic [  DATA_W-1:0] i_beat_data,
    output logic                o_beat_ready,

    // phase control and results
    input  logic             i_phase_end,
    input  logic             i_abort,
    output logic             o_idle,
    output logic             o_fail,
    output logic [IDX_W-1:0] o_fail_seg,
    output logic             o_ecc_ce,
    output logic             o_ecc_ue
);

  localparam int unsigned SEG_W = $clog2(SEGS);
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned NEXT_W = STRIPE_W + 1;
  localparam int unsigned STATE_W = EPOCH_W + NEXT_W + 32;
  localparam int unsigned JOB_W = IDX_W + STRIPE_W + BEATS_W + 1;
  localparam int unsigned BEAT_Q = 8;

  localparam logic [EPOCH_W-1:0] EPOCH_FIRST = 8'd1;
  localparam logic [EPOCH_W-1:0] EPOCH_LAST = 8'd255;
  localparam logic [31:0] CRC_PRESET = 32'hFFFF_FFFF;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [NEXT_W-1:0]  next_stripe;
    logic [31:0]        crc;
  } crc_state_t;

  typedef struct packed {
    logic [IDX_W-1:0]    seg;
    logic [STRIPE_W-1:0] stripe;
    logic [BEATS_W-1:0]  beats;
    logic                last;
  } crc_job_t;

  typedef enum logic [1:0] {
    LK_IDLE,
    LK_WAIT,
    LK_DONE
  } lookup_e;

  // ==========================================================================
  // Input FIFOs
  // ==========================================================================

  crc_job_t              job_in;
  crc_job_t              job_head;
  logic                  job_empty;
  logic                  job_full;
  logic                  job_pop;
  logic     [DATA_W-1:0] beat_head;
  logic                  beat_empty;
  logic                  beat_full;
  logic                  beat_pop;

  assign job_in = '{seg: i_job_seg, stripe: i_job_stripe, beats: i_job_beats, last: i_job_last};

  /* verilator lint_off PINCONNECTEMPTY */
  pen_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOBS)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_abort),
      .i_push (i_job_valid && !job_full),
      .i_data (job_in),
      .i_pop  (job_pop),
      .o_valid(),
      .o_data (job_head),
      .o_empty(job_empty),
      .o_full (job_full),
      .o_free ()
  );

  pen_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(BEAT_Q)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_abort),
      .i_push (i_beat_valid && !beat_full),
      .i_data (i_beat_data),
      .i_pop  (beat_pop),
      .o_valid(),
      .o_data (beat_head),
      .o_empty(beat_empty),
      .o_full (beat_full),
      .o_free ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_beat_ready = !beat_full;

  // ==========================================================================
  // State RAM
  // ==========================================================================

  logic                   ram_req;
  logic                   ram_we;
  logic       [SEG_W-1:0] ram_addr;
  crc_state_t             ram_wdata;
  crc_state_t             ram_rdata;
  logic                   ram_rvalid;
  logic                   ram_ce;
  logic                   ram_ue;

  pen_ecc_sp #(
      .DEPTH(SEGS),
      .WIDTH(STATE_W)
  ) u_state_ram (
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
  // Epoch and clear pass
  // ==========================================================================

  // A word is current only when its epoch matches, so contents left from
  // reset or from earlier phases read as a segment with nothing checked yet.
  // Epoch 0 is never current, and the clear pass writes it everywhere after
  // reset and when the epoch wraps.
  logic [EPOCH_W-1:0] epoch_r;
  logic               clearing_r;
  logic [  SEG_W-1:0] clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r      <= EPOCH_FIRST;
      clearing_r   <= 1'b1;
      clear_addr_r <= '0;
    end else begin
      if (clearing_r) begin
        clear_addr_r <= clear_addr_r + 1'b1;
        if (clear_addr_r == SEG_W'(SEGS - 1)) begin
          clearing_r <= 1'b0;
        end
      end
      if (i_phase_end) begin
        if (epoch_r == EPOCH_LAST) begin
          epoch_r      <= EPOCH_FIRST;
          clearing_r   <= 1'b1;
          clear_addr_r <= '0;
        end else begin
          epoch_r <= epoch_r + 1'b1;
        end
      end
    end
  end

  // Jobs wait out the clear pass, which lasts SEGS cycles. A FETCH accepted
  // meanwhile would hold its read IDs with its beats stalled here, and the
  // other read requesters would get no ID until the pass ends.
  assign o_job_ready = !job_full && !clearing_r;

  // ==========================================================================
  // Active job and lookahead
  // ==========================================================================

  logic                     active_r;
  crc_job_t                 act_job_r;
  logic                     act_first_r;
  logic       [ NEXT_W-1:0] act_next_r;
  logic       [       31:0] act_crc_r;
  logic       [BEATS_W-1:0] act_left_r;
  logic                     act_trailer_r;
  lookup_e                  lookup_r;
  logic       [ NEXT_W-1:0] look_next_r;
  logic       [       31:0] look_crc_r;
  logic                     wb_valid_r;
  logic       [  SEG_W-1:0] wb_addr_r;
  crc_state_t               wb_data_r;
  logic                     fail_r;

  logic                     active_nxt;
  crc_job_t                 act_job_nxt;
  logic                     act_first_nxt;
  logic       [ NEXT_W-1:0] act_next_nxt;
  logic       [       31:0] act_crc_nxt;
  logic       [BEATS_W-1:0] act_left_nxt;
  logic                     act_trailer_nxt;
  lookup_e                  lookup_nxt;
  logic       [ NEXT_W-1:0] look_next_nxt;
  logic       [       31:0] look_crc_nxt;
  logic                     wb_valid_nxt;
  crc_state_t               wb_data_nxt;
  logic                     fail_nxt;

  logic       [       31:0] crc_step;
  logic                     finish;
  logic                     lookup_issue;
  logic       [ NEXT_W-1:0] done_next;
  logic       [       31:0] done_crc;
  logic       [ NEXT_W-1:0] fetched_next;
  logic       [       31:0] fetched_crc;
  logic       [       31:0] trailer_crc;

  pen_xeng_crc128 u_step (
      .i_crc (act_crc_r),
      .i_data(beat_head),
      .o_crc (crc_step)
  );

  // big-endian CRC in trailer bytes 0 to 3
  assign trailer_crc  = {beat_head[7:0], beat_head[15:8], beat_head[23:16], beat_head[31:24]};

  // a word of an earlier epoch means stripe 0 comes next
  assign fetched_next = ram_rdata.epoch == epoch_r && !ram_ue ? ram_rdata.next_stripe : '0;
  assign fetched_crc  = ram_rdata.crc;

  always_comb begin
    active_nxt      = active_r;
    act_job_nxt     = act_job_r;
    act_first_nxt   = act_first_r;
    act_next_nxt    = act_next_r;
    act_crc_nxt     = act_crc_r;
    act_left_nxt    = act_left_r;
    act_trailer_nxt = act_trailer_r;
    lookup_nxt      = lookup_r;
    look_next_nxt   = look_next_r;
    look_crc_nxt    = look_crc_r;
    wb_valid_nxt    = 1'b0;
    wb_data_nxt     = wb_data_r;
    fail_nxt        = 1'b0;
    beat_pop        = 1'b0;
    job_pop         = 1'b0;
    finish          = 1'b0;
    lookup_issue    = 1'b0;
    done_next       = act_first_r ? NEXT_W'(act_job_r.stripe) + 1'b1 : act_next_r;
    done_crc        = act_crc_r;

    // beats of the active job
    if (active_r && !beat_empty) begin
      beat_pop = 1'b1;
      if (act_trailer_r) begin
        finish = 1'b1;
        if (act_first_r && trailer_crc != act_crc_r) begin
          fail_nxt = 1'b1;
        end
      end else begin
        if (act_first_r) begin
          act_crc_nxt = crc_step;
          done_crc    = crc_step;
        end
        act_left_nxt = act_left_r - 1'b1;
        if (act_left_r == 1) begin
          if (act_job_r.last) begin
            act_trailer_nxt = 1'b1;
          end else begin
            finish = 1'b1;
          end
        end
      end
    end

    if (finish) begin
      active_nxt   = 1'b0;
      wb_valid_nxt = act_first_r;
      wb_data_nxt  = '{epoch: epoch_r, next_stripe: done_next, crc: done_crc};
    end

    // lookahead result
    if (lookup_r == LK_WAIT && ram_rvalid) begin
      lookup_nxt    = LK_DONE;
      look_next_nxt = fetched_next;
      look_crc_nxt  = fetched_crc;
    end

    // activate the next job, forwarding from a job of the same segment
    if (!job_empty && (!active_r || finish)) begin
      if (active_r && job_head.seg == act_job_r.seg) begin
        job_pop      = 1'b1;
        act_next_nxt = done_next;
        act_crc_nxt  = done_crc;
      end else if (lookup_r == LK_DONE) begin
        job_pop      = 1'b1;
        act_next_nxt = look_next_r;
        act_crc_nxt  = look_crc_r;
      end else if (lookup_r == LK_WAIT && ram_rvalid) begin
        job_pop      = 1'b1;
        act_next_nxt = fetched_next;
        act_crc_nxt  = fetched_crc;
      end
      if (job_pop) begin
        active_nxt      = 1'b1;
        act_job_nxt     = job_head;
        act_first_nxt   = act_next_nxt == NEXT_W'(job_head.stripe);
        act_left_nxt    = job_head.beats;
        act_trailer_nxt = 1'b0;
        lookup_nxt      = LK_IDLE;
        // a repeated read of stripe 0 must keep the running CRC it forwards
        if (job_head.stripe == 0 && act_first_nxt) begin
          act_crc_nxt = CRC_PRESET;
        end
      end
    end

    // Look up the head job while another segment is active. A job of the
    // active segment waits for forwarding instead, and the write-back has the
    // port first so that no lookup can read a word that is being replaced.
    if (lookup_r == LK_IDLE && !job_empty && !job_pop && !clearing_r && !wb_valid_r) begin
      if (!active_r || job_head.seg != act_job_r.seg) begin
        lookup_issue = 1'b1;
        lookup_nxt   = LK_WAIT;
      end
    end

    // After an error of the phase the remaining beats never come, so the jobs
    // are dropped. A lookup in flight still completes, and a write-back of a
    // finished job still lands.
    if (i_abort) begin
      active_nxt   = 1'b0;
      fail_nxt     = 1'b0;
      lookup_issue = 1'b0;
      lookup_nxt   = lookup_r == LK_WAIT && !ram_rvalid ? LK_WAIT : LK_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      lookup_r   <= LK_IDLE;
      wb_valid_r <= 1'b0;
      fail_r     <= 1'b0;
    end else begin
      active_r   <= active_nxt;
      lookup_r   <= lookup_nxt;
      wb_valid_r <= wb_valid_nxt;
      fail_r     <= fail_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    act_job_r     <= act_job_nxt;
    act_first_r   <= act_first_nxt;
    act_next_r    <= act_next_nxt;
    act_crc_r     <= act_crc_nxt;
    act_left_r    <= act_left_nxt;
    act_trailer_r <= act_trailer_nxt;
    look_next_r   <= look_next_nxt;
    look_crc_r    <= look_crc_nxt;
    wb_data_r     <= wb_data_nxt;
    if (finish) begin
      wb_addr_r <= SEG_W'(act_job_r.seg);
    end
  end

  // ==========================================================================
  // RAM port: clear pass, then write-back, then lookup
  // ==========================================================================

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = SEG_W'(job_head.seg);
    ram_wdata = wb_data_r;
    if (clearing_r) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = clear_addr_r;
      ram_wdata = '0;
    end else if (wb_valid_r) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = wb_addr_r;
    end else if (lookup_issue) begin
      ram_req = 1'b1;
    end
  end

  assign o_idle   = job_empty && beat_empty && !active_r && !wb_valid_r && !clearing_r &&
      lookup_r != LK_WAIT;
  assign o_fail = fail_r;
  assign o_fail_seg = IDX_W'(wb_addr_r);
  assign o_ecc_ce = ram_rvalid && ram_ce;
  assign o_ecc_ue = ram_rvalid && ram_ue;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_lookup_not_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_issue |-> !clearing_r && !wb_valid_r);

  a_rvalid_only_for_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_rvalid |-> lookup_r == LK_WAIT);

  a_job_has_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> i_job_beats != 0);

  a_fail_written_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail_r |-> wb_valid_r);

  a_phase_end_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_phase_end |-> o_idle);

endmodule
