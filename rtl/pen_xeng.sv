// ============================================================================
// pen_xeng.sv : symbol engine of the data phase
// ============================================================================

module pen_xeng
  import pen_pkg::*;
#(
    parameter int unsigned SEGS        = SEG_MAX,
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned FENCE_DEPTH = 16,
    parameter int unsigned READ_JOBS   = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    // only the TRAILERS flag and the kind of the job are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_abort,

    // operations from pen_sched
    input  logic  i_op_valid,
    input  xop_t  i_op,
    output logic  o_op_ready,
    output logic  o_done,
    output xres_t o_res,

    // segments that failed their CRC
    output logic             o_crc_fail_valid,
    output logic [IDX_W-1:0] o_crc_fail_seg,

    // residual checks that failed a TEST
    output logic                o_check_failed,
    output logic                o_chk_fail_valid,
    output logic    [IDX_W-1:0] o_chk_fail_check,
    output gf_syn_t             o_syn,

    // data read port
    output logic    o_rd_req_valid,
    output rd_req_t o_rd_req,
    input  logic    i_rd_req_ready,
    input  logic    i_rd_rsp_valid,
    input  rd_rsp_t i_rd_rsp,
    output logic    o_rd_rsp_ready,

    // data write port
    output logic     o_wr_req_valid,
    output wr_req_t  o_wr_req,
    input  logic     i_wr_req_ready,
    output logic     o_wr_beat_valid,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_beat_ready,
    input  logic     i_wr_rsp_valid,
    input  wr_rsp_t  i_wr_rsp,

    output logic [ECC_CNT_W-1:0] o_ecc_ce,
    output logic [ECC_CNT_W-1:0] o_ecc_ue
);

  localparam int unsigned RANGE_W = ADDR_W + 1;
  localparam int unsigned RJOB_W = ADDR_W + BEATS_W;
  localparam int unsigned RCRED_W = $clog2(RD_OUTSTANDING + 1);
  localparam int unsigned WOUT_W = 8;
  localparam int unsigned BURST_W = $clog2(WR_BURST_MAX);
  localparam int unsigned SYN_POS_W = $clog2(STRIPE_BEATS * STRB_W);
  localparam int unsigned SYN_SEL_W = $clog2(RS_R_MAX);

  // ==========================================================================
  // Skid register
  // ==========================================================================

  logic op_accept;
  logic p0_free;
  logic p0_load;
  logic port_open_r;
  logic skid_valid_r;
  xop_t skid_op_r;
  xop_t in_op;
  logic end_seen_r;

  // Ready is taken from registers only, to keep the fence compare and the
  // claim result off the path to the port. An operation that arrives while
  // the intake register is held waits here and closes the port. The reset
  // input closes the port in the first cycle of a reset, before the registers
  // have seen it.
  assign o_op_ready = port_open_r && i_rst_n && !skid_valid_r && !end_seen_r;
  assign op_accept  = o_op_ready && i_op_valid;
  assign p0_load    = p0_free && (skid_valid_r || op_accept);
  assign in_op      = skid_valid_r ? skid_op_r : i_op;

  // port closed in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_open_r <= 1'b0;
    end else begin
      port_open_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
    end else if (p0_free) begin
      skid_valid_r <= 1'b0;
    end else if (op_accept) begin
      skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_accept) begin
      skid_op_r <= i_op;
    end
  end

  // ==========================================================================
  // Intake register and address ranges
  // ==========================================================================

  logic               p0_valid_r;
  xop_t               p0_op_r;
  logic               p0_rd_check_r;
  logic               p0_crc_r;
  logic [RANGE_W-1:0] p0_rd_start_r;
  logic [RANGE_W-1:0] p0_rd_end_r;
  logic [BEATS_W-1:0] p0_rd_beats_r;
  logic               p0_wr_check_r;
  logic [RANGE_W-1:0] p0_wr_start_r;
  logic [RANGE_W-1:0] p0_wr_end_r;
  logic [ WBEATS_W:0] p0_wr_cmds_r;

  logic               in_reads;
  logic               in_writes;
  logic               in_trailer;
  logic [BEATS_W-1:0] in_rd_beats;
  logic [BEATS_W-1:0] in_wr_beats;
  logic [ ADDR_W-1:0] in_wr_addr;
  logic               p0_accept;
  logic               p0_take;
  logic               p0_claimed;
  logic               p0_first;
  logic               claim_pending_r;
  logic               claim_done_r;
  logic               claim_first_r;
  logic               claim_issue;
  logic               claim_ready;
  logic               claim_result;
  logic               claim_first;
  logic               claim_ce;
  logic               claim_ue;
  xop_t               push_op;
  logic [BEATS_W-1:0] push_rd_beats;
  logic               chained_r;
  logic               error;

  always_comb begin
    in_reads    = in_op.kind inside {XOP_COPY, XOP_FETCH};
    in_writes   = in_op.kind inside {XOP_STORE, XOP_COPY, XOP_BITMAP};
    in_trailer  = in_op.kind == XOP_FETCH && in_op.crc && in_op.last_stripe;
    in_rd_beats = in_op.beats + BEATS_W'(in_trailer);
    in_wr_addr  = in_op.kind == XOP_COPY ? in_op.dest : in_op.addr;
    unique case (in_op.kind)
      XOP_COPY:   in_wr_beats = in_op.beats + BEATS_W'(i_job.flags.trailers);
      XOP_BITMAP: in_wr_beats = BEATS_W'(1);
      default:    in_wr_beats = in_op.beats;
    endcase
  end

  assign p0_free = !p0_valid_r || p0_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p0_valid_r <= 1'b0;
    end else if (p0_free) begin
      p0_valid_r <= skid_valid_r || op_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p0_load) begin
      p0_op_r       <= in_op;
      p0_rd_check_r <= in_reads;
      p0_crc_r      <= in_op.kind == XOP_FETCH && in_op.crc && !chained_r;
      p0_rd_start_r <= {1'b0, in_op.addr};
      p0_rd_end_r   <= {1'b0, in_op.addr} + RANGE_W'({in_rd_beats, 4'b0000});
      p0_rd_beats_r <= in_rd_beats;
      p0_wr_check_r <= in_writes;
      p0_wr_start_r <= {1'b0, in_wr_addr};
      p0_wr_end_r   <= {1'b0, in_wr_addr} + RANGE_W'({in_wr_beats, 4'b0000});
      p0_wr_cmds_r  <= (WBEATS_W + 1)'((in_wr_beats + BEATS_W'(WR_BURST_MAX - 1)) >> BURST_W);
    end
  end

  // ==========================================================================
  // Fence and acceptance
  // ==========================================================================

  logic fence_hit;
  logic source_first;
  logic rd_push;
  logic fence_full;
  logic fence_empty;
  logic fence_alloc;
  logic queue_room;
  logic crc_job_ready;
  logic crc_job_push;
  logic rjob_full;
  logic rjob_empty;
  logic phase_flush;

  pen_xeng_fence #(
      .DEPTH(FENCE_DEPTH)
  ) u_fence (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (phase_flush),
      .i_rd_check  (p0_valid_r && rd_push),
      .i_rd_start  (p0_rd_start_r),
      .i_rd_end    (p0_rd_end_r),
      .i_wr_check  (p0_valid_r && p0_wr_check_r),
      .i_wr_start  (p0_wr_start_r),
      .i_wr_end    (p0_wr_end_r),
      .o_hit       (fence_hit),
      .o_full      (fence_full),
      .i_alloc     (fence_alloc),
      .i_alloc_cmds(p0_wr_cmds_r),
      .i_wr_rsp    (i_wr_rsp_valid),
      .o_empty     (fence_empty)
  );

  // A FETCH chain reads its source with the first group that applies it, and
  // not at all when every group is a clear.
  assign rd_push = p0_rd_check_r && (p0_op_r.kind == XOP_COPY || source_first);

  // After an error the program is only drained, so operations other than END
  // are dropped here without checks, once any claim in flight has returned.
  assign p0_accept = queue_room && !fence_hit && (!rd_push || !rjob_full) &&
      (!p0_wr_check_r || !fence_full) && (!p0_crc_r || (crc_job_ready && p0_claimed));
  assign p0_take = p0_valid_r &&
      (error ? !claim_pending_r && (p0_op_r.kind != XOP_END || queue_room) : p0_accept);
  assign fence_alloc = p0_take && !error && p0_wr_check_r;

  // CRC jobs enter at acceptance so that the state lookup runs ahead of the beats
  assign crc_job_push = p0_take && !error && p0_crc_r;

  // ==========================================================================
  // Stripe claim of a FETCH with crc
  // ==========================================================================

  assign claim_issue = p0_valid_r && p0_crc_r && !claim_pending_r && !claim_done_r && !error;

  pen_xeng_claim #(
      .SEGS(SEGS)
  ) u_claim (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lookup_valid (claim_issue),
      .i_lookup_seg   (p0_op_r.seg),
      .i_lookup_stripe(p0_op_r.stripe),
      .o_lookup_ready (claim_ready),
      .o_result_valid (claim_result),
      .o_result_first (claim_first),
      .i_phase_end    (phase_flush),
      .o_ecc_ce       (claim_ce),
      .o_ecc_ue       (claim_ue)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_pending_r <= 1'b0;
      claim_done_r    <= 1'b0;
    end else if (p0_load) begin
      claim_pending_r <= 1'b0;
      claim_done_r    <= 1'b0;
    end else if (claim_issue && claim_ready) begin
      claim_pending_r <= 1'b1;
    end else if (claim_result) begin
      claim_pending_r <= 1'b0;
      claim_done_r    <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (claim_result) begin
      claim_first_r <= claim_first;
    end
  end

  assign p0_claimed = claim_done_r || claim_result;
  assign p0_first   = claim_done_r ? claim_first_r : claim_first;

  // Only the first read of a last stripe carries the trailer beat
  always_comb begin
    push_op       = p0_op_r;
    push_rd_beats = p0_rd_beats_r;
    if (p0_crc_r && p0_op_r.last_stripe && !p0_first) begin
      push_op.last_stripe = 1'b0;
      push_rd_beats       = p0_rd_beats_r - 1'b1;
    end
  end

  // a group that continues a chain shares the CRC job of the chain head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || phase_flush) begin
      chained_r <= 1'b0;
    end else if (p0_load) begin
      chained_r <= in_op.chain && in_op.kind inside {XOP_FETCH, XOP_SLOT};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || phase_flush) begin
      end_seen_r <= 1'b0;
    end else if (op_accept) begin
      end_seen_r <= i_op.kind == XOP_END;
    end
  end

  // ==========================================================================
  // Read issue
  // ==========================================================================

  logic    [ ADDR_W-1:0] rjob_addr;
  logic    [BEATS_W-1:0] rjob_beats;
  logic                  rjob_pop;
  logic                  rd_valid_r;
  rd_req_t               rd_req_r;
  logic                  rd_active_r;
  logic    [ ADDR_W-1:0] rd_addr_r;
  logic    [BEATS_W-1:0] rd_left_r;
  logic    [RCRED_W-1:0] rd_out_r;
  logic                  rd_load;
  logic                  rd_done_beat;
  logic    [BEATS_W-1:0] rd_chunk;
  logic    [BEATS_W-1:0] rd_chunk_r;
  logic    [BEATS_W-1:0] rd_rest;

  /* verilator lint_off PINCONNECTEMPTY */
  pen_fifo #(
      .WIDTH(RJOB_W),
      .DEPTH(READ_JOBS)
  ) u_read_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(phase_flush || error),
      .i_push (p0_take && !error && rd_push),
      .i_data ({p0_op_r.addr, push_rd_beats}),
      .i_pop  (rjob_pop),
      .o_valid(),
      .o_data ({rjob_addr, rjob_beats}),
      .o_empty(rjob_empty),
      .o_full (rjob_full),
      .o_free ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rjob_pop = !rd_active_r && !rjob_empty && !error;
  assign rd_chunk = rd_left_r > BEATS_W'(RD_BURST_MAX) ? BEATS_W'(RD_BURST_MAX) : rd_left_r;
  assign rd_rest = rd_left_r - rd_chunk_r;
  assign rd_load  = rd_active_r && !error && (!rd_valid_r || i_rd_req_ready) &&
      rd_out_r < RCRED_W'(RD_OUTSTANDING);
  assign rd_done_beat = i_rd_rsp_valid && o_rd_rsp_ready && i_rd_rsp.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || phase_flush) begin
      rd_active_r <= 1'b0;
      rd_valid_r  <= 1'b0;
    end else begin
      if (rjob_pop) begin
        rd_active_r <= 1'b1;
      end else if (rd_load && rd_left_r == rd_chunk_r) begin
        rd_active_r <= 1'b0;
      end else if (error) begin
        rd_active_r <= 1'b0;
      end
      if (rd_load) begin
        rd_valid_r <= 1'b1;
      end else if (i_rd_req_ready) begin
        rd_valid_r <= 1'b0;
      end
    end
  end

  // The burst length is registered with the beats left, so that the address
  // adder starts from a register instead of the length compare. The compare
  // in front of the adder missed 12.5 ns in the netlist of pen_top.
  always_ff @(posedge i_clk) begin
    if (rjob_pop) begin
      rd_addr_r  <= rjob_addr;
      rd_left_r  <= rjob_beats;
      rd_chunk_r <= (rjob_beats > BEATS_W'(RD_BURST_MAX)) ? BEATS_W'(RD_BURST_MAX) : rjob_beats;
    end else if (rd_load) begin
      rd_addr_r  <= rd_addr_r + ADDR_W'({rd_chunk_r, 4'b0000});
      rd_left_r  <= rd_rest;
      rd_chunk_r <= (rd_rest > BEATS_W'(RD_BURST_MAX)) ? BEATS_W'(RD_BURST_MAX) : rd_rest;
    end
    if (rd_load) begin
      rd_req_r <= '{addr: rd_addr_r, beats: rd_chunk_r};
    end
  end

  // commands in flight, counted from presentation to their last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_r <= '0;
    end else begin
      rd_out_r <= rd_out_r + RCRED_W'(rd_load) - RCRED_W'(rd_done_beat);
    end
  end

  assign o_rd_req_valid = rd_valid_r;
  assign o_rd_req       = rd_req_r;

  // ==========================================================================
  // Execution
  // ==========================================================================

  logic                    crc_beat_valid;
  logic                    crc_beat_ready;
  logic                    gather_beat_room;
  logic                    gather_cmd_room;
  logic                    gather_reserve_beat;
  logic                    gather_reserve_cmd;
  logic                    gather_valid;
  logic    [   DATA_W-1:0] gather_data;
  logic                    gather_bad;
  logic                    gather_first;
  logic                    gather_last;
  wr_req_t                 gather_cmd;
  logic                    at_end;
  logic    [          2:0] exec_ce;
  logic    [          2:0] exec_ue;

  // TEST results
  logic                    test_valid;
  logic                    test_nonzero;
  logic                    test_bad;
  logic    [    IDX_W-1:0] test_check;
  logic    [ STRIPE_W-1:0] test_stripe;
  logic    [SYN_POS_W-1:0] test_first_byte;
  logic    [     GF_W-1:0] test_first_value;

  pen_xeng_exec #(
      .DEPTH(QUEUE_DEPTH)
  ) u_exec (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_flush              (phase_flush),
      .i_error              (error),
      .i_trailers           (i_job.flags.trailers),
      .i_push               (p0_take && (!error || p0_op_r.kind == XOP_END)),
      .i_push_op            (push_op),
      .o_room               (queue_room),
      .o_source_first       (source_first),
      .i_rd_rsp_valid       (i_rd_rsp_valid),
      .i_rd_rsp             (i_rd_rsp),
      .o_rd_rsp_ready       (o_rd_rsp_ready),
      .o_crc_beat_valid     (crc_beat_valid),
      .i_crc_beat_ready     (crc_beat_ready),
      .i_gather_beat_room   (gather_beat_room),
      .i_gather_cmd_room    (gather_cmd_room),
      .o_gather_reserve_beat(gather_reserve_beat),
      .o_gather_reserve_cmd (gather_reserve_cmd),
      .o_gather_valid       (gather_valid),
      .o_gather_data        (gather_data),
      .o_gather_bad         (gather_bad),
      .o_gather_first       (gather_first),
      .o_gather_last        (gather_last),
      .o_gather_cmd         (gather_cmd),
      .o_test_valid         (test_valid),
      .o_test_nonzero       (test_nonzero),
      .o_test_bad           (test_bad),
      .o_test_check         (test_check),
      .o_test_stripe        (test_stripe),
      .o_test_first_byte    (test_first_byte),
      .o_test_first_value   (test_first_value),
      .o_at_end             (at_end),
      .o_ecc_ce             (exec_ce),
      .o_ecc_ue             (exec_ue)
  );

  // ==========================================================================
  // CRC check
  // ==========================================================================

  logic             crc_idle;
  logic             crc_fail;
  logic [IDX_W-1:0] crc_fail_seg;
  logic             crc_ce;
  logic             crc_ue;

  pen_xeng_crc #(
      .SEGS(SEGS),
      .JOBS(QUEUE_DEPTH)
  ) u_crc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (crc_job_push),
      .i_job_seg    (p0_op_r.seg),
      .i_job_stripe (p0_op_r.stripe),
      .i_job_beats  (p0_op_r.beats),
      .i_job_first  (p0_first),
      .i_job_trailer(push_op.last_stripe),
      .o_job_ready  (crc_job_ready),
      .i_beat_valid (crc_beat_valid),
      .i_beat_data  (i_rd_rsp.data),
      .o_beat_ready (crc_beat_ready),
      .i_abort      (error),
      .o_idle       (crc_idle),
      .o_fail       (crc_fail),
      .o_fail_seg   (crc_fail_seg),
      .o_ecc_ce     (crc_ce),
      .o_ecc_ue     (crc_ue)
  );

  // ==========================================================================
  // Write gather
  // ==========================================================================

  logic gather_idle;
  logic gather_send_idle;
  logic gather_ce;
  logic gather_ue;

  pen_xeng_gather u_gather (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (phase_flush),
      .i_stop         (error),
      .o_beat_room    (gather_beat_room),
      .o_cmd_room     (gather_cmd_room),
      .i_reserve_beat (gather_reserve_beat),
      .i_reserve_cmd  (gather_reserve_cmd),
      .i_wr_valid     (gather_valid),
      .i_wr_data      (gather_data),
      .i_wr_bad       (gather_bad),
      .i_wr_first     (gather_first),
      .i_wr_last      (gather_last),
      .i_wr_cmd       (gather_cmd),
      .o_wr_req_valid (o_wr_req_valid),
      .o_wr_req       (o_wr_req),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_beat_valid(o_wr_beat_valid),
      .o_wr_beat      (o_wr_beat),
      .i_wr_beat_ready(i_wr_beat_ready),
      .o_idle         (gather_idle),
      .o_send_idle    (gather_send_idle),
      .o_ecc_ce       (gather_ce),
      .o_ecc_ue       (gather_ue)
  );

  // ==========================================================================
  // Errors, completion and results
  // ==========================================================================

  logic  [WOUT_W-1:0] wr_out_r;
  logic               bus_error_r;
  logic               ecc_error_r;
  logic               phase_open_r;
  logic               aborted_r;
  logic  [ CNT_W-1:0] crc_failures_r;
  logic               done_r;
  xres_t              res_r;
  logic               drained;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_out_r <= '0;
    end else begin
      wr_out_r <= wr_out_r + WOUT_W'(o_wr_req_valid && i_wr_req_ready) - WOUT_W'(i_wr_rsp_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || phase_flush) begin
      bus_error_r    <= 1'b0;
      ecc_error_r    <= 1'b0;
      crc_failures_r <= '0;
    end else begin
      if ((i_rd_rsp_valid && o_rd_rsp_ready && i_rd_rsp.bus_error) ||
          (i_wr_rsp_valid && i_wr_rsp.bus_error)) begin
        bus_error_r <= 1'b1;
      end
      if ((i_rd_rsp_valid && o_rd_rsp_ready && i_rd_rsp.ecc_error) || exec_ue != 0 || crc_ue ||
          claim_ue || gather_ue) begin
        ecc_error_r <= 1'b1;
      end
      if (crc_fail) begin
        crc_failures_r <= crc_failures_r + 1'b1;
      end
    end
  end

  // An abort seen between phases is ignored, because pen_jobq keeps it raised
  // until the phase answers done and the next phase must not inherit it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || phase_flush) begin
      phase_open_r <= 1'b0;
      aborted_r    <= 1'b0;
    end else begin
      if (op_accept) begin
        phase_open_r <= 1'b1;
      end
      if (i_abort && (phase_open_r || op_accept)) begin
        aborted_r <= 1'b1;
      end
    end
  end

  // An abort stops the phase as an error does, without an error flag
  assign error = bus_error_r || ecc_error_r || aborted_r;

  // ==========================================================================
  // Residual check results
  // ==========================================================================

  logic                test_fail;
  logic                test_report;
  logic                check_failed_r;
  logic [STRIPE_W-1:0] fail_stripe_r;
  logic                chk_fail_valid_r;
  logic [   IDX_W-1:0] chk_fail_check_r;

  // A TEST that read a poisoned word, or that ends after an error, is not
  // reported, because the phase fails anyway
  assign test_fail = test_valid && test_nonzero && !test_bad && !error;

  // Cleared with done, so that the next phase starts with the flag low while
  // o_res keeps check_error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || done_r) begin
      check_failed_r <= 1'b0;
      fail_stripe_r  <= '0;
    end else if (test_fail && !check_failed_r) begin
      check_failed_r <= 1'b1;
      fail_stripe_r  <= test_stripe;
    end
  end

  // only failures of the first failing stripe go to location
  assign test_report = test_fail && (!check_failed_r || test_stripe == fail_stripe_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_fail_valid_r <= 1'b0;
    end else begin
      chk_fail_valid_r <= test_report;
    end
  end

  always_ff @(posedge i_clk) begin
    if (test_fail) begin
      chk_fail_check_r <= test_check;
    end
  end

  assign o_check_failed   = check_failed_r;
  assign o_chk_fail_valid = chk_fail_valid_r;
  assign o_chk_fail_check = chk_fail_check_r;

  // ==========================================================================
  // Syndrome of an RS job
  // ==========================================================================

  gf_syn_t                 syn_r;
  gf_syn_t                 syn_nxt;
  logic    [SYN_POS_W-1:0] syn_pos_r;
  logic                    syn_rs;
  logic                    syn_lower;
  logic                    syn_equal;
  logic                    syn_write;

  // S is kept past done, so that location reads it after the phase
  assign syn_rs    = i_job.kind == KIND_RS;
  assign syn_lower = !check_failed_r || test_first_byte < syn_pos_r;
  assign syn_equal = check_failed_r && test_first_byte == syn_pos_r;
  assign syn_write = test_report && syn_rs && (syn_lower || syn_equal);

  always_comb begin
    syn_nxt = syn_lower ? '0 : syn_r;
    if (test_check < IDX_W'(RS_R_MAX)) begin
      syn_nxt[test_check[SYN_SEL_W-1:0]] = test_first_value;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      syn_r     <= '0;
      syn_pos_r <= '0;
    end else if (syn_write) begin
      syn_r     <= syn_nxt;
      syn_pos_r <= syn_lower ? test_first_byte : syn_pos_r;
    end
  end

  assign o_syn = syn_r;

  assign drained = at_end && rd_out_r == 0 && !rd_valid_r && wr_out_r == 0 && crc_idle &&
      gather_send_idle && !o_wr_req_valid && (error || gather_idle) && !done_r;
  assign phase_flush = drained;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      res_r  <= '0;
    end else begin
      done_r <= drained;
      if (drained) begin
        res_r <= '{
            crc_error: crc_failures_r != 0 || crc_fail,
            crc_failures: crc_failures_r + CNT_W'(crc_fail),
            check_error: check_failed_r,
            bus_error: bus_error_r,
            ecc_error: ecc_error_r && !bus_error_r
        };
      end
    end
  end

  assign o_done = done_r;
  assign o_res = res_r;
  assign o_crc_fail_valid = crc_fail;
  assign o_crc_fail_seg = crc_fail_seg;

  // ==========================================================================
  // SEC-DED events
  // ==========================================================================

  assign o_ecc_ce = ECC_CNT_W'(exec_ce) + ECC_CNT_W'(crc_ce) + ECC_CNT_W'(claim_ce) +
      ECC_CNT_W'(gather_ce);
  assign o_ecc_ue = ECC_CNT_W'(exec_ue) + ECC_CNT_W'(crc_ue) + ECC_CNT_W'(claim_ue) +
      ECC_CNT_W'(gather_ue);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rd_req_valid && !o_wr_req_valid &&
                   !o_wr_beat_valid && !o_done && !o_chk_fail_valid && !o_check_failed);

  a_op_port_closed_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_op_ready);

  a_op_port_closed_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_op_ready);

  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_rd_req_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> o_rd_req.beats != 0 && o_rd_req.beats <= BEATS_W'(RD_BURST_MAX));

  a_rd_chunk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_active_r |-> rd_chunk_r == rd_chunk);

  a_rd_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_out_r <= RCRED_W'(RD_OUTSTANDING));

  a_rd_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_rsp_valid && o_rd_rsp_ready |-> rd_out_r != 0);

  a_wr_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_rsp_valid |-> wr_out_r != 0);

  a_wr_rsp_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_rsp_valid |-> !fence_empty);

  a_wr_req_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid |-> o_wr_req.beats != 0 && o_wr_req.beats <= WBEATS_W'(WR_BURST_MAX));

  a_read_not_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p0_take && !error && rd_push |-> !fence_hit);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_claim_before_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_job_push |-> p0_claimed);

  a_no_read_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aborted_r && !(o_rd_req_valid && !i_rd_req_ready) |=> !o_rd_req_valid);

  // Skid and intake registers
  a_skid_behind_p0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> p0_valid_r);

  a_skid_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_accept && !p0_free |=> skid_valid_r && skid_op_r == $past(
      i_op
  ));

  a_skid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r && !p0_free |=> skid_valid_r && $stable(
      skid_op_r
  ));

  a_skid_to_p0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r && p0_free |=> p0_valid_r && !skid_valid_r && p0_op_r == $past(
      skid_op_r
  ));

  a_port_to_p0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_accept && p0_free |=> p0_valid_r && !skid_valid_r && p0_op_r == $past(
      i_op
  ));

  a_p0_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p0_valid_r && !p0_take |=> p0_valid_r && $stable(
      p0_op_r
  ));

  a_p0_empty_without_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p0_free && !op_accept && !skid_valid_r |=> !p0_valid_r);

  a_intake_empty_at_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_flush |-> !p0_valid_r && !skid_valid_r);

  // Residual check results
  a_test_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p0_valid_r && p0_op_r.kind == XOP_TEST |-> !p0_op_r.chain && !chained_r &&
        p0_op_r.beats != 0 && p0_op_r.beats <= BEATS_W'(STRIPE_BEATS));

  a_chk_fail_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chk_fail_valid |-> o_check_failed);

  a_chk_fail_pulse_from_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chk_fail_valid |-> $past(test_fail));

  a_first_fail_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_fail && !check_failed_r |=> o_check_failed && o_chk_fail_valid && o_chk_fail_check == $past(
      test_check
  ));

  a_later_stripe_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_valid && check_failed_r && test_stripe != fail_stripe_r |=> !o_chk_fail_valid);

  // A poisoned word has always raised the phase error by the time its TEST
  // ends, because the read error behind the poison is counted first
  a_poison_has_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_valid && test_bad |-> error);

  a_poisoned_test_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_valid && (test_bad || error) |=> !o_chk_fail_valid);

  a_check_failed_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_check_failed && !o_done |=> o_check_failed);

  a_check_failed_low_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |=> !o_check_failed && fail_stripe_r == '0);

  a_check_failed_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_check_failed && !test_fail |=> !o_check_failed);

  a_check_error_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_res.check_error == o_check_failed);

  // Syndrome capture
  a_syn_cleared_by_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_syn == '0 && syn_pos_r == '0);

  a_syn_changes_at_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(test_report && syn_rs) |=> $stable(
      o_syn
  ) && $stable(
      syn_pos_r
  ));

  a_syn_binary_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !syn_rs |=> $stable(o_syn));

  a_syn_first_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_report && syn_rs && !check_failed_r |=> syn_pos_r == $past(
      test_first_byte
  ));

  a_syn_position_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_failed_r && !o_done |=> syn_pos_r <= $past(
      syn_pos_r
  ));

  a_syn_byte_of_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    syn_write && test_check < IDX_W'(RS_R_MAX) |=> o_chk_fail_valid && o_syn[$past(
      test_check[SYN_SEL_W-1:0]
  )] == $past(
      test_first_value
  ) && o_syn[$past(
      test_check[SYN_SEL_W-1:0]
  )] != '0);

  a_syn_later_byte_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_report && syn_rs && check_failed_r && test_first_byte > syn_pos_r |=> $stable(
      o_syn
  ));

  a_test_result_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_valid |-> !drained);

`ifndef SYNTHESIS
  // assertion helpers, never synthesized
  // verilator coverage_off
  localparam int unsigned INTAKE_TAG_W = 8;

  logic [INTAKE_TAG_W-1:0] accept_tag_r;
  logic [INTAKE_TAG_W-1:0] take_tag_r;
  logic [INTAKE_TAG_W-1:0] skid_tag_r;
  logic [INTAKE_TAG_W-1:0] p0_tag_r;
  logic [INTAKE_TAG_W-1:0] held;

  // Each operation carries its acceptance count through both registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_tag_r <= '0;
      take_tag_r   <= '0;
    end else begin
      accept_tag_r <= accept_tag_r + INTAKE_TAG_W'(op_accept);
      take_tag_r   <= take_tag_r + INTAKE_TAG_W'(p0_take);
    end
    if (op_accept) begin
      skid_tag_r <= accept_tag_r;
    end
    if (p0_load) begin
      p0_tag_r <= skid_valid_r ? skid_tag_r : accept_tag_r;
    end
  end

  assign held = accept_tag_r - take_tag_r;

  a_intake_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held == INTAKE_TAG_W'(p0_valid_r) + INTAKE_TAG_W'(skid_valid_r));

  a_intake_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p0_take |-> p0_tag_r == take_tag_r);

  a_skid_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r |-> skid_tag_r == INTAKE_TAG_W'(p0_tag_r + 1'b1));
  // verilator coverage_on
`endif

endmodule
