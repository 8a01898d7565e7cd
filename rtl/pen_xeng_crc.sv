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

    // one job a FETCH with crc, then its payload beats and any trailer beat
    input  logic                i_job_valid,
    input  logic [   IDX_W-1:0] i_job_seg,
    input  logic [STRIPE_W-1:0] i_job_stripe,
    input  logic [ BEATS_W-1:0] i_job_beats,
    input  logic                i_job_first,
    input  logic                i_job_trailer,
    output logic                o_job_ready,
    input  logic                i_beat_valid,
    input  logic [  DATA_W-1:0] i_beat_data,
    output logic                o_beat_ready,

    // phase control and results
    input  logic             i_abort,
    output logic             o_idle,
    output logic             o_fail,
    output logic [IDX_W-1:0] o_fail_seg,
    output logic             o_ecc_ce,
    output logic             o_ecc_ue
);

  localparam int unsigned SEG_W = $clog2(SEGS);
  localparam int unsigned JOB_W = IDX_W + STRIPE_W + BEATS_W + 2;
  localparam int unsigned BEAT_Q = 8;

  localparam logic [31:0] CRC_PRESET = 32'hFFFF_FFFF;

  typedef struct packed {
    logic [IDX_W-1:0]    seg;
    logic [STRIPE_W-1:0] stripe;
    logic [BEATS_W-1:0]  beats;
    logic                first;    // first read of the stripe in the attempt
    logic                trailer;  // the trailer beat follows the payload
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
  logic     [DATA_W-1:0] beat_fifo_data;
  logic                  beat_fifo_pop;
  logic                  beat_empty;
  logic                  beat_full;
  logic                  beat_pop;

  assign job_in = '{
          seg: i_job_seg,
          stripe: i_job_stripe,
          beats: i_job_beats,
          first: i_job_first,
          trailer: i_job_trailer
      };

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
      .i_pop  (beat_fifo_pop),
      .o_valid(),
      .o_data (beat_fifo_data),
      .o_empty(beat_empty),
      .o_full (beat_full),
      .o_free ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_beat_ready = !beat_full;

  // ==========================================================================
  // Beat head register
  // ==========================================================================

  // The CRC step and the trailer compare take the head beat from this
  // register, so that the FIFO read mux stays out of the 128-bit step. It is
  // refilled in the cycle its beat is taken.
  logic              beat_head_valid_r;
  logic              beat_head_valid_nxt;
  logic [DATA_W-1:0] beat_head_r;

  assign beat_fifo_pop = !beat_empty && (!beat_head_valid_r || beat_pop) && !i_abort;

  always_comb begin
    beat_head_valid_nxt = beat_head_valid_r;
    if (i_abort) begin
      beat_head_valid_nxt = 1'b0;
    end else if (beat_fifo_pop) begin
      beat_head_valid_nxt = 1'b1;
    end else if (beat_pop) begin
      beat_head_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_head_valid_r <= 1'b0;
    end else begin
      beat_head_valid_r <= beat_head_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_fifo_pop) begin
      beat_head_r <= beat_fifo_data;
    end
  end

  // ==========================================================================
  // CRC-value RAM
  // ==========================================================================

  logic             ram_req;
  logic             ram_we;
  logic [SEG_W-1:0] ram_addr;
  logic [     31:0] ram_rdata;
  logic             ram_rvalid;
  logic             ram_ce;
  logic             ram_ue;
  logic [     31:0] wb_data_r;

  pen_ecc_sp #(
      .DEPTH(SEGS),
      .WIDTH(32)
  ) u_value_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (ram_req),
      .i_we    (ram_we),
      .i_addr  (ram_addr),
      .i_wdata (wb_data_r),
      .o_rvalid(ram_rvalid),
      .o_rdata (ram_rdata),
      .o_ce    (ram_ce),
      .o_ue    (ram_ue)
  );

  assign o_job_ready = !job_full;

  // ==========================================================================
  // Active job and lookahead
  // ==========================================================================

  logic                   active_r;
  crc_job_t               act_job_r;
  logic     [       31:0] act_crc_r;
  logic     [BEATS_W-1:0] act_left_r;
  logic                   act_trailer_r;
  lookup_e                lookup_r;
  logic     [       31:0] look_crc_r;
  logic                   wb_valid_r;
  logic     [  SEG_W-1:0] wb_addr_r;
  logic                   fail_r;
  logic     [  IDX_W-1:0] fail_seg_r;

  logic                   active_nxt;
  crc_job_t               act_job_nxt;
  logic     [       31:0] act_crc_nxt;
  logic     [BEATS_W-1:0] act_left_nxt;
  logic                   act_trailer_nxt;
  lookup_e                lookup_nxt;
  logic     [       31:0] look_crc_nxt;
  logic                   wb_valid_nxt;
  logic     [       31:0] wb_data_nxt;
  logic                   fail_nxt;

  logic     [       31:0] crc_step;
  logic                   finish;
  logic                   lookup_issue;
  logic     [       31:0] done_crc;
  logic     [       31:0] trailer_crc;
  logic                   head_stored;
  logic                   head_forward;

  pen_xeng_crc128 u_step (
      .i_crc (act_crc_r),
      .i_data(beat_head_r),
      .o_crc (crc_step)
  );

  // big-endian CRC in trailer bytes 0 to 3
  assign trailer_crc = {
    beat_head_r[7:0], beat_head_r[15:8], beat_head_r[23:16], beat_head_r[31:24]
  };

  // The head continues from the active job when that is the first read of
  // its previous stripe, and otherwise from the CRC-value RAM
  assign head_forward = active_r && act_job_r.first && act_job_r.seg == job_head.seg;
  assign head_stored = job_head.first && job_head.stripe != 0 && !head_forward;

  always_comb begin
    active_nxt      = active_r;
    act_job_nxt     = act_job_r;
    act_crc_nxt     = act_crc_r;
    act_left_nxt    = act_left_r;
    act_trailer_nxt = act_trailer_r;
    lookup_nxt      = lookup_r;
    look_crc_nxt    = look_crc_r;
    wb_valid_nxt    = 1'b0;
    wb_data_nxt     = wb_data_r;
    fail_nxt        = 1'b0;
    beat_pop        = 1'b0;
    job_pop         = 1'b0;
    finish          = 1'b0;
    lookup_issue    = 1'b0;
    done_crc        = act_crc_r;

    // beats of the active job
    if (active_r && beat_head_valid_r) begin
      beat_pop = 1'b1;
      if (act_trailer_r) begin
        finish = 1'b1;
        if (trailer_crc != act_crc_r) begin
          fail_nxt = 1'b1;
        end
      end else begin
        if (act_job_r.first) begin
          act_crc_nxt = crc_step;
          done_crc    = crc_step;
        end
        act_left_nxt = act_left_r - 1'b1;
        if (act_left_r == 1) begin
          if (act_job_r.trailer) begin
            act_trailer_nxt = 1'b1;
          end else begin
            finish = 1'b1;
          end
        end
      end
    end

    // a first read that is not of a last stripe leaves its CRC for the next
    if (finish) begin
      active_nxt   = 1'b0;
      wb_valid_nxt = act_job_r.first && !act_job_r.trailer;
      wb_data_nxt  = done_crc;
    end

    // lookahead result
    if (lookup_r == LK_WAIT && ram_rvalid) begin
      lookup_nxt   = LK_DONE;
      look_crc_nxt = ram_rdata;
    end

    // activate the next job
    if (!job_empty && (!active_r || finish)) begin
      if (!job_head.first || job_head.stripe == 0) begin
        job_pop     = 1'b1;
        act_crc_nxt = CRC_PRESET;
      end else if (head_forward) begin
        job_pop     = 1'b1;
        act_crc_nxt = done_crc;
      end else if (lookup_r == LK_DONE) begin
        job_pop     = 1'b1;
        act_crc_nxt = look_crc_r;
      end else if (lookup_r == LK_WAIT && ram_rvalid) begin
        job_pop     = 1'b1;
        act_crc_nxt = ram_rdata;
      end
      if (job_pop) begin
        active_nxt      = 1'b1;
        act_job_nxt     = job_head;
        act_left_nxt    = job_head.beats;
        act_trailer_nxt = 1'b0;
        lookup_nxt      = LK_IDLE;
      end
    end

    // Look up the head job ahead of its beats. The write-back has the port
    // first, so that no lookup reads a word that is being replaced.
    if (lookup_r == LK_IDLE && !job_empty && !job_pop && !wb_valid_r && head_stored) begin
      lookup_issue = 1'b1;
      lookup_nxt   = LK_WAIT;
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
    act_crc_r     <= act_crc_nxt;
    act_left_r    <= act_left_nxt;
    act_trailer_r <= act_trailer_nxt;
    look_crc_r    <= look_crc_nxt;
    wb_data_r     <= wb_data_nxt;
    if (finish) begin
      wb_addr_r  <= SEG_W'(act_job_r.seg);
      fail_seg_r <= act_job_r.seg;
    end
  end

  // ==========================================================================
  // RAM port: write-back, then lookup
  // ==========================================================================

  always_comb begin
    ram_req  = 1'b0;
    ram_we   = 1'b0;
    ram_addr = SEG_W'(job_head.seg);
    if (wb_valid_r) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = wb_addr_r;
    end else if (lookup_issue) begin
      ram_req = 1'b1;
    end
  end

  assign o_idle = job_empty && beat_empty && !beat_head_valid_r && !active_r && !wb_valid_r &&
      lookup_r != LK_WAIT;
  assign o_fail = fail_r;
  assign o_fail_seg = fail_seg_r;
  assign o_ecc_ce = ram_rvalid && ram_ce;
  assign o_ecc_ue = ram_rvalid && ram_ue;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_lookup_not_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_issue |-> !wb_valid_r);

  a_rvalid_only_for_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_rvalid |-> lookup_r == LK_WAIT);

  a_job_has_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> i_job_beats != 0);

  a_trailer_only_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid && i_job_trailer |-> i_job_first);

  a_head_load_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_fifo_pop |-> !beat_head_valid_r || beat_pop);

  a_head_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_head_valid_r && !beat_pop && !i_abort |=> beat_head_valid_r && $stable(
      beat_head_r
  ));

  a_head_no_bubble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !beat_empty && !i_abort |=> beat_head_valid_r);

  a_head_cleared_on_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !beat_head_valid_r);

  a_job_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> !job_full);

endmodule
