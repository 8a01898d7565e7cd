// ============================================================================
// pen_jobq_sva.sv : job queue checker bound into pen_jobq
// ============================================================================

module pen_jobq_sva
  import pen_pkg::*;
  import pen_jobq_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    // fetch
    input logic                                      i_reserve,
    input logic        [ CTX_CNT_W-1:0]              i_reserve_count,
    input logic                                      i_fill_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t                                     i_fill_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                      i_fill_done,
    input outcome_e                                  i_fill_outcome,
    // dispatch
    input logic                                      i_dispatch,
    input logic                                      i_disp_skip,
    input logic                                      i_load_go,
    input logic                                      i_coding_go,
    input logic                                      i_coding_invalid,
    input logic                                      i_coding_bad,
    // coding job
    input logic                                      i_exec_stop,
    input outcome_e                                  i_exec_stop_outcome,
    input logic                                      i_exec_stoppable,
    input logic                                      i_exec_busy,
    input logic                                      i_exec_done,
    input outcome_e                                  i_exec_outcome,
    // profile load
    input logic                                      i_load_valid,
    input logic                                      i_load_ready,
    input logic                                      i_load_done,
    input outcome_e                                  i_load_outcome,
    input logic                                      i_load_abort,
    // structure and data phases of the coding job
    input logic                                      i_peel_start,
    input logic                                      i_peel_locate,
    input logic                                      i_peel_done,
    input logic                                      i_sched_start,
    input phase_e                                    i_sched_phase,
    input logic                                      i_sched_done,
    input logic                                      i_sched_check_error,
    // records
    input logic                                      i_rec_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input cpl_rec_t                                  i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                      i_rec_done,
    input logic                                      i_halted,
    input logic                                      i_discard,
    // state
    input logic        [     SEQ_W-1:0]              i_alloc,
    input logic        [     SEQ_W-1:0]              i_fill,
    input logic        [     SEQ_W-1:0]              i_disp,
    input logic        [     SEQ_W-1:0]              i_cpl,
    input ctx_state_e  [  CONTEXTS-1:0]              i_ctx_state,
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t       [  CONTEXTS-1:0]              i_ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input outcome_e    [  CONTEXTS-1:0]              i_ctx_outcome,
    input logic        [  CONTEXTS-1:0]              i_ctx_coded,
    input logic                                      i_abort_pend,
    input logic        [     SEQ_W-1:0]              i_abort_seq,
    input logic        [     SEQ_W-1:0]              i_abort_target,
    input logic                                      i_coding_hold,
    input logic        [     CTX_W-1:0]              i_coding_ctx,
    input load_state_e                               i_ld_state,
    input logic        [     CTX_W-1:0]              i_load_ctx,
    // cycle count
    input logic        [  CONTEXTS-1:0][CYCLE_W-1:0] i_ctx_stamp,
    input logic        [   CYCLE_W-1:0]              i_now,
    input logic        [CYCLE_HALF-1:0]              i_cycles_low,
    input logic                                      i_cycles_carry
);

  // ==========================================================================
  // Reference job window, one entry a context in sequence order
  // ==========================================================================

  logic     [   SEQ_W-1:0]            alloc_r;
  logic     [   SEQ_W-1:0]            fill_r;
  logic     [   SEQ_W-1:0]            disp_r;
  logic     [   SEQ_W-1:0]            cpl_r;

  logic     [CONTEXTS-1:0]            started_r;
  logic     [CONTEXTS-1:0]            coded_r;
  logic     [CONTEXTS-1:0]            loaded_r;
  logic     [CONTEXTS-1:0]            decided_r;
  outcome_e [CONTEXTS-1:0]            outcome_r;
  logic     [CONTEXTS-1:0][TAG_W-1:0] tag_r;
  logic     [CONTEXTS-1:0][      7:0] opcode_r;
  logic     [CONTEXTS-1:0]            check_r;
  logic     [CONTEXTS-1:0]            check_failed_r;

  logic                               coding_r;
  logic     [   CTX_W-1:0]            coding_ctx_r;
  logic                               stopped_r;
  outcome_e                           stop_cause_r;
  logic                               loading_r;
  logic                               load_wait_r;
  logic     [   CTX_W-1:0]            load_ctx_r;

  logic                               abort_eval_r;
  logic     [   SEQ_W-1:0]            abort_seq_r;
  logic     [   SEQ_W-1:0]            abort_target_r;
  logic                               load_abort_due_r;

  logic                               peel_open_r;
  logic                               peel_locating_r;
  logic                               sched_open_r;
  phase_e                             sched_phase_r;
  logic                               check_fail_r;

  logic     [   CTX_W-1:0]            fill_idx;
  logic     [   CTX_W-1:0]            disp_idx;
  logic     [   CTX_W-1:0]            cpl_idx;
  logic     [   CTX_W-1:0]            target_idx;
  logic     [   CTX_W-1:0]            self_idx;
  logic     [   SEQ_W-1:0]            used;

  assign fill_idx   = fill_r[CTX_W-1:0];
  assign disp_idx   = disp_r[CTX_W-1:0];
  assign cpl_idx    = cpl_r[CTX_W-1:0];
  assign target_idx = abort_target_r[CTX_W-1:0];
  assign self_idx   = abort_seq_r[CTX_W-1:0];
  assign used       = alloc_r - cpl_r;

  // State of an ABORT's target when the ABORT is evaluated
  logic in_window;
  logic target_queued;
  logic target_coding;
  logic target_loading;
  logic target_found;

  assign in_window = abort_eval_r && ((abort_target_r - cpl_r) < (abort_seq_r - cpl_r));
  assign target_queued = in_window && !started_r[target_idx] && !decided_r[target_idx];
  assign target_coding = in_window && coded_r[target_idx] && !decided_r[target_idx] &&
      i_exec_stoppable && !i_exec_done;
  assign target_loading = in_window && loaded_r[target_idx] && !decided_r[target_idx] &&
      !(load_wait_r && i_load_done);
  assign target_found = target_queued || target_coding || target_loading;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r          <= '0;
      fill_r           <= '0;
      disp_r           <= '0;
      cpl_r            <= '0;
      started_r        <= '0;
      coded_r          <= '0;
      loaded_r         <= '0;
      decided_r        <= '0;
      coding_r         <= 1'b0;
      stopped_r        <= 1'b0;
      loading_r        <= 1'b0;
      load_wait_r      <= 1'b0;
      abort_eval_r     <= 1'b0;
      load_abort_due_r <= 1'b0;
      check_failed_r   <= '0;
      peel_open_r      <= 1'b0;
      peel_locating_r  <= 1'b0;
      sched_open_r     <= 1'b0;
      sched_phase_r    <= PH_DATA;
      check_fail_r     <= 1'b0;
    end else begin
      if (i_reserve) begin
        alloc_r <= alloc_r + SEQ_W'(i_reserve_count);
      end

      if (i_fill_valid) begin
        fill_r                   <= fill_r + 1'b1;
        tag_r[fill_idx]          <= i_fill_desc.tag;
        opcode_r[fill_idx]       <= i_fill_desc.opcode;
        check_r[fill_idx]        <= i_fill_desc.flags.check;
        started_r[fill_idx]      <= 1'b0;
        check_failed_r[fill_idx] <= 1'b0;
        coded_r[fill_idx]        <= 1'b0;
        loaded_r[fill_idx]       <= 1'b0;
        decided_r[fill_idx]      <= i_fill_done;
        outcome_r[fill_idx]      <= i_fill_outcome;
      end
      abort_eval_r <= i_fill_valid && !i_fill_done && (i_fill_desc.opcode == OPC_ABORT);
      if (i_fill_valid) begin
        abort_seq_r    <= fill_r;
        abort_target_r <= i_fill_desc.target;
      end

      if (i_dispatch) begin
        disp_r <= disp_r + 1'b1;
      end
      if (i_coding_go) begin
        started_r[disp_idx] <= 1'b1;
        coded_r[disp_idx]   <= 1'b1;
        coding_r            <= 1'b1;
        coding_ctx_r        <= disp_idx;
        stopped_r           <= 1'b0;
      end
      if (i_load_go) begin
        started_r[disp_idx] <= 1'b1;
        loaded_r[disp_idx]  <= 1'b1;
        loading_r           <= 1'b1;
        load_ctx_r          <= disp_idx;
      end
      if (i_coding_invalid) begin
        decided_r[disp_idx] <= 1'b1;
        outcome_r[disp_idx] <= OUT_PROFILE_INVAL;
      end
      if (i_coding_bad) begin
        decided_r[disp_idx] <= 1'b1;
        outcome_r[disp_idx] <= OUT_BAD_DESC;
      end

      if (i_exec_stop && !stopped_r) begin
        stopped_r    <= 1'b1;
        stop_cause_r <= i_exec_stop_outcome;
      end
      if (i_exec_done) begin
        coding_r                     <= 1'b0;
        decided_r[coding_ctx_r]      <= 1'b1;
        outcome_r[coding_ctx_r]      <= i_exec_outcome;
        check_failed_r[coding_ctx_r] <= check_fail_r && !i_halted;
      end

      // A data phase that reports a failing residual check marks the rest
      // of its attempt, up to the structure phase of the next one
      if (i_peel_start || i_peel_locate) begin
        peel_open_r     <= 1'b1;
        peel_locating_r <= i_peel_locate;
      end
      if (i_peel_start) begin
        check_fail_r <= 1'b0;
      end
      if (i_peel_done) begin
        peel_open_r <= 1'b0;
      end
      if (i_sched_start) begin
        sched_open_r  <= 1'b1;
        sched_phase_r <= i_sched_phase;
      end
      if (i_sched_done) begin
        sched_open_r <= 1'b0;
        if (sched_phase_r == PH_DATA) begin
          check_fail_r <= i_sched_check_error && check_r[coding_ctx_r];
        end
      end
      if (i_coding_go) begin
        check_fail_r <= 1'b0;
      end

      if (i_load_valid && i_load_ready) begin
        load_wait_r <= 1'b1;
      end
      if (load_wait_r && i_load_done) begin
        loading_r             <= 1'b0;
        load_wait_r           <= 1'b0;
        decided_r[load_ctx_r] <= 1'b1;
        outcome_r[load_ctx_r] <= i_load_outcome;
      end

      // ABORT evaluation
      load_abort_due_r <= target_loading;
      if (abort_eval_r) begin
        decided_r[self_idx] <= 1'b1;
        outcome_r[self_idx] <= target_found ? OUT_COMPLETE : OUT_NOT_FOUND;
      end
      if (target_queued) begin
        decided_r[target_idx] <= 1'b1;
        outcome_r[target_idx] <= OUT_ABORTED;
      end

      if (i_rec_done) begin
        cpl_r <= cpl_r + 1'b1;
      end
      if (i_discard) begin
        fill_r   <= alloc_r;
        disp_r   <= alloc_r;
        cpl_r    <= alloc_r;
        coding_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Neighbour rules: fetch, coding job, loader and record writer
  // ==========================================================================

  e_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_reserve || (!i_halted && i_reserve_count != '0
                     && SEQ_W'(i_reserve_count) <= SEQ_W'(CONTEXTS) - used));

  e_fill_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_fill_valid || (fill_r != alloc_r));

  // CHECK is refused with ENCODE and RESUME, and ignored with LOAD_PROFILE
  // and ABORT
  e_fill_check_opcode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_fill_valid && !i_fill_done && i_fill_desc.flags.check)
      || ((i_fill_desc.opcode != OPC_ENCODE) && (i_fill_desc.opcode != OPC_RESUME)));

  e_fill_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(abort_eval_r && i_fill_valid));

  e_exec_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_exec_busy || coding_r) && (!i_exec_stoppable || i_exec_busy));

  e_exec_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_exec_done || (coding_r && !i_exec_busy));

  e_exec_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !coding_r || i_exec_busy || i_exec_done);

  e_exec_stop_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_exec_done && stopped_r) || (i_exec_outcome == stop_cause_r));

  e_load_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load_done || load_wait_r);

  e_load_abort_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_load_done && i_load_abort) || (i_load_outcome == OUT_ABORTED));

  e_peel_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_peel_done || (peel_open_r && !i_peel_start && !i_peel_locate));

  e_sched_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_sched_done || (sched_open_r && !i_sched_start));

  e_check_no_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(check_fail_r && i_sched_start && (i_sched_phase == PH_COMMIT)));

  e_check_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(check_fail_r && i_exec_done && !i_halted)
      || ((i_exec_outcome != OUT_COMPLETE) && (i_exec_outcome != OUT_PARTIAL)));

  e_record_presented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rec_done || i_rec_valid);

  // ==========================================================================
  // Window of jobs and contexts
  // ==========================================================================

  p_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (used <= SEQ_W'(CONTEXTS)) && ((fill_r - cpl_r) <= used)
      && ((disp_r - cpl_r) <= (fill_r - cpl_r)));

  p_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_alloc == alloc_r) && (i_fill == fill_r) && (i_disp == disp_r) && (i_cpl == cpl_r));

  // A coding job that runs with CHECK is a DECODE
  p_coding_check_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_coding_go && i_ctx_desc[disp_idx].flags.check)
      || (i_ctx_desc[disp_idx].opcode == OPC_DECODE));

  // A context is free exactly when no job of the window holds it
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    logic [CTX_W-1:0] offset;

    assign offset = CTX_W'(ctx) - cpl_idx;

    p_ctx_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_ctx_state[ctx] == CTX_FREE) == (SEQ_W'(offset) >= used));

    p_ctx_fetch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_ctx_state[ctx] == CTX_FETCH)
        == ((SEQ_W'(offset) >= (fill_r - cpl_r)) && (SEQ_W'(offset) < used)));

    // Invariants of the fetched jobs that make the proof inductive
    logic fetched;

    assign fetched = SEQ_W'(offset) < (fill_r - cpl_r);

    h_ctx_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !fetched || (((i_ctx_state[ctx] == CTX_DONE) == decided_r[ctx])
                     && ((i_ctx_state[ctx] == CTX_QUEUED) == (!started_r[ctx] && !decided_r[ctx]))
                     && ((i_ctx_state[ctx] == CTX_RUN) == (started_r[ctx] && !decided_r[ctx]))));

    h_ctx_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !fetched || ((i_ctx_desc[ctx].tag == tag_r[ctx]) && (i_ctx_desc[ctx].opcode == opcode_r[ctx])
                     && (!decided_r[ctx] || (i_ctx_outcome[ctx] == outcome_r[ctx]))));

    h_ctx_check :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !fetched || ((i_ctx_desc[ctx].flags.check == check_r[ctx])
                     && (!check_r[ctx] || decided_r[ctx]
                         || ((opcode_r[ctx] != OPC_ENCODE) && (opcode_r[ctx] != OPC_RESUME)))
                     && (!(check_r[ctx] && coded_r[ctx]) || (opcode_r[ctx] == OPC_DECODE))));

    h_ctx_started :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !fetched || (started_r[ctx] == (coded_r[ctx] || loaded_r[ctx]))
        && !(coded_r[ctx] && loaded_r[ctx])
        && (!started_r[ctx] || (SEQ_W'(offset) < (disp_r - cpl_r)))
        && (!(coded_r[ctx] && !decided_r[ctx]) || (coding_r && coding_ctx_r == CTX_W'(ctx)))
        && (!(loaded_r[ctx] && !decided_r[ctx]) || (loading_r && load_ctx_r == CTX_W'(ctx))));

    h_ctx_coded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !fetched || ((i_ctx_coded[ctx] == coded_r[ctx])
                     && (!coded_r[ctx] || (i_coding_hold && (i_coding_ctx == CTX_W'(ctx))))));

    h_ctx_opcode :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !fetched || ((!coded_r[ctx] || (opcode_r[ctx] == OPC_DECODE) || (opcode_r[ctx] == OPC_ENCODE)
                      || (opcode_r[ctx] == OPC_RESUME))
                     && (!loaded_r[ctx] || (opcode_r[ctx] == OPC_LOAD))));

    h_ctx_dispatched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !fetched || (SEQ_W'(offset) >= (disp_r - cpl_r)) || started_r[ctx] || decided_r[ctx]);
  end

  logic [SEQ_W-1:0] coding_offset;
  logic [SEQ_W-1:0] load_offset;

  assign coding_offset = SEQ_W'(CTX_W'(coding_ctx_r - cpl_idx));
  assign load_offset   = SEQ_W'(CTX_W'(load_ctx_r - cpl_idx));

  h_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_abort_pend == abort_eval_r)
      && (!abort_eval_r || ((i_abort_seq == abort_seq_r) && (i_abort_target == abort_target_r)
                            && (abort_seq_r == fill_r - 1'b1) && (fill_r != cpl_r)
                            && !started_r[self_idx]
                            && !decided_r[self_idx] && (opcode_r[self_idx] == OPC_ABORT))));

  h_coding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !coding_r || (i_coding_hold && (i_coding_ctx == coding_ctx_r)
                    && (coding_offset < (disp_r - cpl_r)) && coded_r[coding_ctx_r]
                    && !decided_r[coding_ctx_r]));

  h_coding_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_coding_hold || ((SEQ_W'(CTX_W'(i_coding_ctx - cpl_idx)) < (disp_r - cpl_r))
                         && coded_r[i_coding_ctx]));

  h_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (loading_r == (i_ld_state != LD_IDLE)) && (load_wait_r == (i_ld_state == LD_WAIT))
      && ((i_ld_state == LD_IDLE) || (i_ld_state == LD_REQ) || (i_ld_state == LD_WAIT))
      && (!loading_r || ((i_load_ctx == load_ctx_r) && (load_offset < (disp_r - cpl_r))
                         && loaded_r[load_ctx_r] && !decided_r[load_ctx_r])));

  h_load_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load_abort || loading_r);

  // Jobs posted before the running load
  logic [CTX_W-1:0] load_pos;

  assign load_pos = i_load_ctx - i_cpl[CTX_W-1:0];

  // Every earlier job is complete or is the running coding job, so only
  // coding jobs can mark a slot busy while the load is checked
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_load_earlier
    logic [CTX_W-1:0] pos;

    assign pos = CTX_W'(ctx) - i_cpl[CTX_W-1:0];

    p_load_earlier_coding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !((i_ld_state != LD_IDLE) && (pos < load_pos)
          && ((i_ctx_state[ctx] == CTX_QUEUED) || (i_ctx_state[ctx] == CTX_RUN)))
        || (i_ctx_desc[ctx].opcode == OPC_DECODE) || (i_ctx_desc[ctx].opcode == OPC_ENCODE)
        || (i_ctx_desc[ctx].opcode == OPC_RESUME));
  end

  // ==========================================================================
  // Every job starts at most once and ends exactly once
  // ==========================================================================

  p_dispatch_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_dispatch || (disp_r != fill_r));

  p_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_coding_go || i_load_go || i_coding_invalid || i_coding_bad)
      || (!started_r[disp_idx] && !decided_r[disp_idx]));

  p_dispatch_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (3'(i_disp_skip) + 3'(i_load_go) + 3'(i_coding_go) + 3'(i_coding_invalid)
       + 3'(i_coding_bad)) <= 3'd1);

  p_skip_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_disp_skip || decided_r[disp_idx]);

  p_exec_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_exec_done || (coded_r[coding_ctx_r] && !decided_r[coding_ctx_r]));

  p_load_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(load_wait_r && i_load_done) || (loaded_r[load_ctx_r] && !decided_r[load_ctx_r]));

  p_one_coding_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_coding_go && coding_r));

  p_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load_go && loading_r));

  // ==========================================================================
  // Records in posting order, one a job, with its own outcome
  // ==========================================================================

  p_record_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rec_valid || ((cpl_r != fill_r) && decided_r[cpl_idx]));

  p_record_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rec_valid || ((i_rec.seq == cpl_r) && (i_rec.tag == tag_r[cpl_idx])
                       && (i_rec.opcode == opcode_r[cpl_idx])));

  p_record_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rec_valid || (i_rec.outcome == outcome_r[cpl_idx]));

  // No COMPLETE or PARTIAL record after a failing residual check
  p_check_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rec_valid && check_failed_r[cpl_idx])
      || ((i_rec.outcome != OUT_COMPLETE) && (i_rec.outcome != OUT_PARTIAL)));

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_check
    h_check_failed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !check_failed_r[ctx]
        || (coded_r[ctx] && decided_r[ctx] && (outcome_r[ctx] != OUT_COMPLETE)
            && (outcome_r[ctx] != OUT_PARTIAL)));
  end

  // ==========================================================================
  // ABORT, evaluated in the cycle after its descriptor arrives
  // ==========================================================================

  p_abort_holds_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(abort_eval_r && i_dispatch));

  p_abort_stops_coding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !target_coding || (i_exec_stop && (i_exec_stop_outcome == OUT_ABORTED)));

  p_abort_stops_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !load_abort_due_r || i_load_abort);

  p_stop_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_exec_stop || i_exec_stoppable);

  // ==========================================================================
  // Cycle count of the records, against a plain 32-bit count
  // ==========================================================================

  // The proof holds from any counter value, so it covers the carry between
  // the halves, which no bounded run from reset reaches.
  logic [ CYCLE_W-1:0]              cycles_r;
  logic [CONTEXTS-1:0][CYCLE_W-1:0] stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles_r <= '0;
    end else begin
      cycles_r <= cycles_r + 1'b1;
      if (i_dispatch) begin
        stamp_r[disp_idx] <= cycles_r;
      end
    end
  end

  p_cycles_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_now == cycles_r);

  p_cycles_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cycles_carry || (i_cycles_low == '0));

  p_record_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rec_valid || (i_rec.cycles == cycles_r - stamp_r[cpl_idx]));

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_stamp
    logic [CTX_W-1:0] offset;

    assign offset = CTX_W'(ctx) - cpl_idx;

    h_ctx_stamp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (SEQ_W'(offset) >= (disp_r - cpl_r)) || (i_ctx_stamp[ctx] == stamp_r[ctx]));
  end

endmodule
