// ============================================================================
// pen_jobq_fv.sv : proof harness of the job queue
// ============================================================================

// The fetch, record and coding job units are black boxes cut free by the
// script, so their outputs are constrained only by the neighbour rules below.
// With EXEC_KEPT the script keeps the coding job unit, and its rules are
// proved. NO_HALT leaves out record write errors, so the queue never halts.
module pen_jobq_fv
  import pen_pkg::*;
  import pen_jobq_pkg::*;
#(
    parameter bit EXEC_KEPT = 1'b0,
    parameter bit NO_HALT   = 1'b0
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input cfg_t                      i_cfg,
    input logic                      i_axi_idle,
    input logic                      i_rd_req_ready,
    input logic                      i_rd_rsp_valid,
    input rd_rsp_t                   i_rd_rsp,
    input logic                      i_wr_req_ready,
    input logic                      i_wr_beat_ready,
    input logic                      i_wr_rsp_valid,
    input wr_rsp_t                   i_wr_rsp,
    input logic                      i_load_ready,
    input logic                      i_load_done,
    input outcome_e                  i_load_outcome,
    input prof_info_t [PROFILES-1:0] i_prof,
    input logic       [PROFILES-1:0] i_slot_lost,
    input logic                      i_peel_done,
    input peel_sum_t                 i_peel_sum,
    input loc_res_t                  i_peel_loc,
    input logic                      i_gfinv_done,
    input gfinv_res_t                i_gfinv_res,
    input loc_res_t                  i_gfinv_loc,
    input logic                      i_sched_done,
    input sched_res_t                i_sched_res,
    input logic                      i_state_done,
    input state_res_t                i_state_res,
    input state_info_t               i_state_info,
    input resume_sum_t               i_resume_sum,
    input logic                      i_load_check
);

  // The initial value marks the first cycle of the proof, which starts in reset

  /* verilator lint_off PROCASSINIT */
  logic first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ==========================================================================
  // Unit, with the checker of pen_jobq_bind.sv
  // ==========================================================================

  pen_jobq u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .o_stat         (),
      .o_evt          (),
      .i_axi_idle     (i_axi_idle),
      .o_rd_req_valid (),
      .o_rd_req       (),
      .i_rd_req_ready (i_rd_req_ready),
      .i_rd_rsp_valid (i_rd_rsp_valid),
      .i_rd_rsp       (i_rd_rsp),
      .o_rd_rsp_ready (),
      .o_wr_req_valid (),
      .o_wr_req       (),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_beat_valid(),
      .o_wr_beat      (),
      .i_wr_beat_ready(i_wr_beat_ready),
      .i_wr_rsp_valid (i_wr_rsp_valid),
      .i_wr_rsp       (i_wr_rsp),
      .o_load_valid   (),
      .o_load         (),
      .i_load_ready   (i_load_ready),
      .i_load_done    (i_load_done),
      .i_load_outcome (i_load_outcome),
      .o_load_abort   (),
      .o_slot_busy    (),
      .i_prof         (i_prof),
      .i_slot_lost    (i_slot_lost),
      .o_job          (),
      .o_abort        (),
      .o_peel_start   (),
      .o_peel_locate  (),
      .i_peel_done    (i_peel_done),
      .i_peel_sum     (i_peel_sum),
      .i_peel_loc     (i_peel_loc),
      .o_gfinv_start  (),
      .o_gfinv_locate (),
      .i_gfinv_done   (i_gfinv_done),
      .i_gfinv_res    (i_gfinv_res),
      .i_gfinv_loc    (i_gfinv_loc),
      .o_sched_start  (),
      .o_sched_phase  (),
      .o_sched_failed (),
      .o_sched_unknown(),
      .i_sched_done   (i_sched_done),
      .i_sched_res    (i_sched_res),
      .o_state_clear   (),
      .o_state_load    (),
      .o_state_save    (),
      .o_state_save_cmd(),
      .o_state_identity(),
      .i_state_done    (i_state_done),
      .i_state_res     (i_state_res),
      .i_state_info    (i_state_info),
      .i_resume_sum    (i_resume_sum)
  );

  // The loader's check state, cut free like the loader itself
  pen_jobq_load_sva u_jobq_load_sva (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load_valid(u_dut.o_load_valid),
      .i_load_ready(i_load_ready),
      .i_load_done (i_load_done),
      .i_load_check(i_load_check),
      .i_ld_state  (u_dut.ld_state_r)
  );

  // ==========================================================================
  // Environment: the checker's neighbour rules
  // ==========================================================================

  logic [SEQ_W-1:0] used;

  assign used = u_dut.u_jobq_sva.alloc_r - u_dut.u_jobq_sva.cpl_r;

  // State image operations in flight, answered once each
  logic state_start;
  logic state_open_r;

  assign state_start = u_dut.o_state_clear || u_dut.o_state_load || u_dut.o_state_save;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_open_r <= 1'b0;
    end else if (state_start) begin
      state_open_r <= 1'b1;
    end else if (i_state_done) begin
      state_open_r <= 1'b0;
    end
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      if (u_dut.reserve) begin
        assume (!u_dut.halted_r && u_dut.reserve_count != '0);
        assume (SEQ_W'(u_dut.reserve_count) <= SEQ_W'(CONTEXTS) - used);
      end
      if (u_dut.fill_valid) begin
        assume (u_dut.u_jobq_sva.fill_r != u_dut.u_jobq_sva.alloc_r);
        assume (!u_dut.u_jobq_sva.abort_eval_r);
      end
      if (u_dut.fill_valid && !u_dut.fill_done && u_dut.fill_desc.flags.check) begin
        assume ((u_dut.fill_desc.opcode != OPC_ENCODE) && (u_dut.fill_desc.opcode != OPC_RESUME));
      end
      if (u_dut.fill_valid && !u_dut.fill_done && u_dut.fill_desc.flags.keep
          && (u_dut.fill_desc.opcode != OPC_LOAD) && (u_dut.fill_desc.opcode != OPC_ABORT)) begin
        assume ((u_dut.fill_desc.opcode != OPC_ENCODE) && !u_dut.fill_desc.flags.check);
      end
      if (i_state_done) begin
        assume (state_open_r && !state_start);
      end
      if (!EXEC_KEPT && u_dut.exec_busy) begin
        assume (u_dut.u_jobq_sva.coding_r);
      end
      if (!EXEC_KEPT && u_dut.exec_stoppable) begin
        assume (u_dut.exec_busy);
      end
      if (!EXEC_KEPT && u_dut.exec_done) begin
        assume (u_dut.u_jobq_sva.coding_r && !u_dut.exec_busy);
      end
      if (!EXEC_KEPT && u_dut.u_jobq_sva.coding_r) begin
        assume (u_dut.exec_busy || u_dut.exec_done);
      end
      if (!EXEC_KEPT && u_dut.exec_done && u_dut.u_jobq_sva.stopped_r) begin
        assume (u_dut.exec_outcome == u_dut.u_jobq_sva.stop_cause_r);
      end
      if (!EXEC_KEPT && u_dut.u_jobq_sva.check_fail_r && u_dut.o_sched_start) begin
        assume (u_dut.o_sched_phase != PH_COMMIT);
      end
      if (!EXEC_KEPT && u_dut.u_jobq_sva.check_fail_r && u_dut.exec_done && !u_dut.halted_r) begin
        assume ((u_dut.exec_outcome != OUT_COMPLETE) && (u_dut.exec_outcome != OUT_PARTIAL));
      end
      if (NO_HALT) begin
        assume (!u_dut.ring_error);
      end
      if (i_peel_done) begin
        assume (u_dut.u_jobq_sva.peel_open_r && !u_dut.o_peel_start && !u_dut.o_peel_locate);
      end
      if (i_sched_done) begin
        assume (u_dut.u_jobq_sva.sched_open_r && !u_dut.o_sched_start);
      end
      if (i_load_done) begin
        assume (u_dut.u_jobq_sva.load_wait_r);
      end
      if (i_load_done && u_dut.o_load_abort) begin
        assume (i_load_outcome == OUT_ABORTED);
      end
      if (i_load_check) begin
        assume (u_jobq_load_sva.open_r && !i_load_done && !i_load_ready);
      end
      if (u_dut.rec_done) begin
        assume (u_dut.rec_valid);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_abort_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.u_jobq_sva.target_queued);

  c_abort_coding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.u_jobq_sva.target_coding);

  c_abort_loading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.u_jobq_sva.target_loading);

  c_abort_not_found :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.u_jobq_sva.abort_eval_r && !u_dut.u_jobq_sva.target_found);

  // ==========================================================================
  // Invariants of the coding job unit that make its rules inductive
  // ==========================================================================

  if (EXEC_KEPT) begin : g_exec
    exec_state_e state;
    logic        peel_wait;
    logic        sched_wait;
    logic        outcome_ok;

    assign state = u_dut.u_exec.state_r;
    assign peel_wait = (state == EX_PEEL) || (state == EX_MARK)
                       || ((state == EX_LOCATE) && (u_dut.u_exec.job_r.kind != KIND_RS));
    assign sched_wait = (state == EX_DATA) || (state == EX_COMMIT) || (state == EX_BITMAP_CHECK)
        || (state == EX_BITMAP);
    assign outcome_ok = (u_dut.u_exec.outcome_r != OUT_COMPLETE)
        && (u_dut.u_exec.outcome_r != OUT_PARTIAL);

    h_exec_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state <= EX_SAVE) && (!u_dut.u_exec.done_r || (state == EX_IDLE))
        && (u_dut.u_jobq_sva.coding_r == ((state != EX_IDLE) || u_dut.u_exec.done_r))
        && (!u_dut.clear_armed_r || (u_dut.halted_r && !u_dut.u_jobq_sva.coding_r)));

    h_exec_stop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (u_dut.u_exec.stop_r == u_dut.u_jobq_sva.stopped_r)
        && (!u_dut.u_exec.stop_r
            || ((u_dut.u_exec.stop_cause_r == u_dut.u_jobq_sva.stop_cause_r)
                && ((u_dut.u_exec.stop_cause_r == OUT_ABORTED)
                    || (u_dut.u_exec.stop_cause_r == OUT_ECC_ERROR))
                && (state != EX_BITMAP_CHECK) && (state != EX_SAVE)
                && ((state != EX_BITMAP) || u_dut.u_exec.failed_r)
                && (!(u_dut.u_exec.failed_r || u_dut.u_exec.done_r) || (state == EX_MARK)
                    || ((state == EX_LOAD) && u_dut.u_exec.mark_load_r)
                    || (u_dut.u_exec.outcome_r == u_dut.u_exec.stop_cause_r)))));

    h_exec_peel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (peel_wait == (u_dut.u_jobq_sva.peel_open_r || u_dut.u_exec.peel_start_r
                       || u_dut.u_exec.peel_locate_r))
        && !(u_dut.u_jobq_sva.peel_open_r
             && (u_dut.u_exec.peel_start_r || u_dut.u_exec.peel_locate_r))
        && (!u_dut.u_exec.peel_locate_r || (state == EX_LOCATE))
        && (!u_dut.u_exec.peel_start_r || (state != EX_LOCATE))
        && (!u_dut.u_jobq_sva.peel_open_r
            || (u_dut.u_jobq_sva.peel_locating_r == (state == EX_LOCATE))));

    h_exec_sched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (sched_wait == (u_dut.u_jobq_sva.sched_open_r || u_dut.u_exec.sched_start_r))
        && !(u_dut.u_jobq_sva.sched_open_r && u_dut.u_exec.sched_start_r)
        && (!u_dut.u_jobq_sva.sched_open_r
            || (u_dut.u_jobq_sva.sched_phase_r == u_dut.u_exec.sched_phase_r))
        && ((state != EX_DATA) || (u_dut.u_exec.sched_phase_r == PH_DATA))
        && ((state != EX_COMMIT) || (u_dut.u_exec.sched_phase_r == PH_COMMIT))
        && ((state != EX_BITMAP_CHECK) || (u_dut.u_exec.sched_phase_r == PH_BITMAP_CHECK))
        && ((state != EX_BITMAP) || (u_dut.u_exec.sched_phase_r == PH_BITMAP)));

    // One state image operation at a time, in its own states only
    logic state_wait;

    assign state_wait = (state == EX_CLEAR) || (state == EX_LOAD) || (state == EX_SAVE);

    h_exec_state_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_wait == (state_open_r || state_start)) && !(state_open_r && state_start)
        && (!state_start || ((u_dut.o_state_clear == (state == EX_CLEAR))
                             && (u_dut.o_state_load == (state == EX_LOAD))))
        && ((state != EX_CLEAR)
            || ((u_dut.u_exec.job_r.opcode == OPC_DECODE) && u_dut.u_exec.job_r.flags.keep
                && !u_dut.u_exec.failed_r))
        && ((state != EX_LOAD) || (u_dut.u_exec.job_r.opcode == OPC_RESUME))
        && ((state != EX_LOAD) || u_dut.u_exec.mark_load_r || !u_dut.u_exec.failed_r)
        && ((state != EX_SAVE)
            || (u_dut.u_exec.job_r.flags.keep && !u_dut.u_exec.failed_r
                && !u_dut.u_exec.stop_r && !outcome_ok)));

    h_exec_check :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!u_dut.u_jobq_sva.coding_r
         || (u_dut.u_exec.job_r.flags.check
             == u_dut.u_jobq_sva.check_r[u_dut.u_jobq_sva.coding_ctx_r]))
        && (!u_dut.u_exec.failed_r
            || (outcome_ok && ((state == EX_BITMAP) || (state == EX_MARK) || (state == EX_IDLE)
                               || ((state == EX_LOAD) && u_dut.u_exec.mark_load_r))))
        && ((state != EX_MARK)
            || (u_dut.u_exec.failed_r && (u_dut.u_exec.outcome_r == OUT_CRC_ERROR)))
        && (!((state == EX_LOAD) && u_dut.u_exec.mark_load_r)
            || (u_dut.u_exec.failed_r && (u_dut.u_exec.outcome_r == OUT_CRC_ERROR)))
        && ((state != EX_GFINV) || (u_dut.u_exec.job_r.kind == KIND_RS))
        && ((state != EX_LOCATE) || u_dut.u_exec.job_r.flags.check)
        && (!u_dut.u_exec.job_r.flags.check || (state == EX_IDLE)
            || (u_dut.u_exec.job_r.opcode == OPC_DECODE))
        && (!(u_dut.u_jobq_sva.check_fail_r && u_dut.u_jobq_sva.coding_r)
            || u_dut.u_exec.job_r.flags.check)
        && (!u_dut.u_jobq_sva.check_fail_r || (state == EX_IDLE) || (state == EX_LOCATE)
            || (state == EX_MARK) || (state == EX_BITMAP)
            || ((state == EX_PEEL) && u_dut.u_exec.peel_start_r))
        && (!u_dut.u_jobq_sva.check_fail_r
            || ((state != EX_COMMIT) && (state != EX_BITMAP_CHECK)
                && ((state != EX_BITMAP) || u_dut.u_exec.failed_r)
                && (!u_dut.u_exec.done_r || outcome_ok || u_dut.halted_r))));
  end

  // Stops and errors after the structure phase, with the coding job unit
  // kept. A data or location phase that ends stopped or failed leads to the
  // writing pass of the bitmap with the erasure set known, which lists the
  // failed-segment store with it.
  if (EXEC_KEPT) begin : g_stop
    logic data_stop_r;

    always_ff @(posedge i_clk) begin
      data_stop_r <= i_rst_n && !u_dut.u_exec.i_halt
          && (((u_dut.u_exec.state_r == EX_DATA) && i_sched_done
               && (u_dut.u_exec.stopping || i_sched_res.bus_error || i_sched_res.ecc_error))
              || ((u_dut.u_exec.state_r == EX_LOCATE) && u_dut.u_exec.loc_done
                  && (u_dut.u_exec.stopping || !u_dut.u_exec.loc_one)));
    end

    // An unknown erasure set is only ever handed to the writing pass
    h_stop_known_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!u_dut.u_exec.unknown_r
         || (u_dut.u_exec.failed_r
             && ((u_dut.u_exec.state_r == EX_BITMAP) || (u_dut.u_exec.state_r == EX_IDLE))))
        && (!data_stop_r
            || ((u_dut.u_exec.state_r == EX_BITMAP) && u_dut.u_exec.failed_r && !u_dut.u_exec.unknown_r
                && u_dut.u_exec.sched_start_r && (u_dut.u_exec.sched_phase_r == PH_BITMAP))));

    c_stop_data_bitmap :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        data_stop_r && u_dut.u_exec.stop_r);
  end

  // CHECK attempts, with the coding job unit kept
  if (EXEC_KEPT) begin : g_check
    logic located_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || u_dut.coding_go) begin
        located_r <= 1'b0;
      end else if (u_dut.u_jobq_sva.check_fail_r && u_dut.o_peel_locate) begin
        located_r <= 1'b1;
      end
    end

    c_check_located_commit :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        located_r && u_dut.o_sched_start && (u_dut.o_sched_phase == PH_COMMIT));

    c_check_errors_detected :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        u_dut.u_jobq_sva.check_fail_r && u_dut.exec_done
        && (u_dut.exec_outcome == OUT_ERRORS_DET));

    c_check_record :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        u_dut.rec_valid && u_dut.u_jobq_sva.check_failed_r[u_dut.cpl_idx]);

    c_check_no_residual :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        located_r && i_peel_done && !u_dut.u_jobq_sva.peel_locating_r
        && (i_peel_sum.residual == '0));
  end

  // Jobs with state images, with the coding job unit kept
  if (EXEC_KEPT) begin : g_state
    c_state_save :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.o_state_save);

    c_state_mark_load :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        u_dut.o_state_load && u_dut.u_exec.mark_load_r);

    c_state_held_slots :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        u_dut.exec_done && (u_dut.exec_outcome == OUT_BAD_DESC));

    c_state_kept_record :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.rec_valid && u_dut.rec.res.kept);
  end

  c_overlap_bad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.coding_bad);

  c_window_full_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      used == SEQ_W'(CONTEXTS) && u_dut.rec_done && u_dut.cpl_r == SEQ_W'(CONTEXTS + 1));

endmodule
