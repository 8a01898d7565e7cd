// ============================================================================
// pen_jobq.sv : job contexts, dispatch, abort and completion order
// ============================================================================

module pen_jobq
  import pen_pkg::*;
  import pen_jobq_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  cfg_t                      i_cfg,
  output jq_stat_t                  o_stat,
  output jq_evt_t                   o_evt,
  input  logic                      i_axi_idle,
  output logic                      o_rd_req_valid,
  output rd_req_t                   o_rd_req,
  input  logic                      i_rd_req_ready,
  input  logic                      i_rd_rsp_valid,
  input  rd_rsp_t                   i_rd_rsp,
  output logic                      o_rd_rsp_ready,
  output logic                      o_wr_req_valid,
  output wr_req_t                   o_wr_req,
  input  logic                      i_wr_req_ready,
  output logic                      o_wr_beat_valid,
  output wr_beat_t                  o_wr_beat,
  input  logic                      i_wr_beat_ready,
  input  logic                      i_wr_rsp_valid,
  input  wr_rsp_t                   i_wr_rsp,
  output logic                      o_load_valid,
  output load_cmd_t                 o_load,
  input  logic                      i_load_ready,
  input  logic                      i_load_done,
  input  outcome_e                  i_load_outcome,
  output logic                      o_load_abort,
  output logic       [PROFILES-1:0] o_slot_busy,
  input  prof_info_t [PROFILES-1:0] i_prof,
  input  logic       [PROFILES-1:0] i_slot_lost,
  output job_t                      o_job,
  output logic                      o_abort,
  output logic                      o_peel_start,
  output logic                      o_peel_locate,
  input  logic                      i_peel_done,
  input  peel_sum_t                 i_peel_sum,
  input  loc_res_t                  i_peel_loc,
  output logic                      o_gfinv_start,
  output logic                      o_gfinv_locate,
  input  logic                      i_gfinv_done,
  input  gfinv_res_t                i_gfinv_res,
  input  loc_res_t                  i_gfinv_loc,
  output logic                      o_sched_start,
  output phase_e                    o_sched_phase,
  output logic                      o_sched_failed,
  output logic                      o_sched_unknown,
  input  logic                      i_sched_done,
  input  sched_res_t                i_sched_res,
  output logic                      o_state_clear,
  output logic                      o_state_load,
  output logic                      o_state_save,
  output state_save_cmd_t           o_state_save_cmd,
  output logic       [ IDENT_W-1:0] o_state_identity,
  input  logic                      i_state_done,
  input  state_res_t                i_state_res,
  input  state_info_t               i_state_info,
  input  resume_sum_t               i_resume_sum
);

  // ==========================================================================
  // State
  // ==========================================================================

  // Contexts are used in sequence order, so context j holds the job whose
  // sequence number ends in j. The pointers are the sequence numbers of the
  // next job to reserve, to receive its descriptor, to dispatch and to record.
  logic        [     SEQ_W-1:0]              alloc_r;
  logic        [     SEQ_W-1:0]              alloc_nxt;
  logic        [     SEQ_W-1:0]              fill_r;
  logic        [     SEQ_W-1:0]              fill_nxt;
  logic        [     SEQ_W-1:0]              disp_r;
  logic        [     SEQ_W-1:0]              disp_nxt;
  logic        [     SEQ_W-1:0]              cpl_r;
  logic        [     SEQ_W-1:0]              cpl_nxt;

  ctx_state_e  [  CONTEXTS-1:0]              ctx_state_r;
  ctx_state_e  [  CONTEXTS-1:0]              ctx_state_nxt;
  desc_t       [  CONTEXTS-1:0]              ctx_desc_r;
  desc_t       [  CONTEXTS-1:0]              ctx_desc_nxt;
  outcome_e    [  CONTEXTS-1:0]              ctx_outcome_r;
  outcome_e    [  CONTEXTS-1:0]              ctx_outcome_nxt;
  logic        [  CONTEXTS-1:0]              ctx_coded_r;
  logic        [  CONTEXTS-1:0]              ctx_coded_nxt;
  logic        [  CONTEXTS-1:0][CYCLE_W-1:0] ctx_stamp_r;
  logic        [  CONTEXTS-1:0][CYCLE_W-1:0] ctx_stamp_nxt;

  logic                                      abort_pend_r;
  logic                                      abort_pend_nxt;
  logic        [     SEQ_W-1:0]              abort_seq_r;
  logic        [     SEQ_W-1:0]              abort_seq_nxt;
  logic        [     SEQ_W-1:0]              abort_target_r;
  logic        [     SEQ_W-1:0]              abort_target_nxt;

  load_state_e                               ld_state_r;
  load_state_e                               ld_state_nxt;
  logic                                      load_active;
  load_cmd_t                                 load_cmd_r;
  load_cmd_t                                 load_cmd_nxt;
  logic        [     CTX_W-1:0]              load_ctx_r;
  logic        [     CTX_W-1:0]              load_ctx_nxt;
  logic                                      load_abort_r;
  logic                                      load_abort_nxt;

  logic                                      coding_hold_r;
  logic                                      coding_hold_nxt;
  logic        [     CTX_W-1:0]              coding_ctx_r;
  logic        [     CTX_W-1:0]              coding_ctx_nxt;

  logic                                      halted_r;
  logic                                      halted_nxt;
  logic                                      clear_armed_r;
  logic                                      clear_armed_nxt;
  logic        [CYCLE_HALF-1:0]              cycles_low_r;
  logic        [CYCLE_HALF-1:0]              cycles_high_r;
  logic                                      cycles_carry_r;
  logic        [   CYCLE_W-1:0]              now;
  logic        [   CYCLE_W-1:0]              head_stamp_r;

  // ==========================================================================
  // Submodule nets
  // ==========================================================================

  logic                                      reserve;
  logic        [ CTX_CNT_W-1:0]              reserve_count;
  logic        [    RING_W-1:0]              sq_head;
  logic                                      fill_valid;
  desc_t                                     fill_desc;
  logic                                      fill_done;
  outcome_e                                  fill_outcome;

  logic                                      exec_start;
  logic                                      exec_stop;
  outcome_e                                  exec_stop_outcome;
  logic                                      exec_stoppable;
  logic                                      exec_busy;
  logic                                      exec_done;
  outcome_e                                  exec_outcome;
  cres_t                                     exec_res;
  job_phase_e                                exec_phase;

  logic                                      rec_valid;
  cpl_rec_t                                  rec;
  logic                                      rec_done;
  logic        [     SEQ_W-1:0]              rec_seq;
  logic                                      ring_error;
  logic                                      cpl_busy;
  logic        [    RING_W-1:0]              cq_head;
  logic                                      cq_phase;

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  logic        [ CTX_CNT_W-1:0]              used;
  logic        [ CTX_CNT_W-1:0]              free;
  logic        [     CTX_W-1:0]              fill_idx;
  logic        [     CTX_W-1:0]              disp_idx;
  logic        [     CTX_W-1:0]              cpl_idx;

  assign used     = CTX_CNT_W'(alloc_r - cpl_r);
  assign free     = CTX_CNT_W'(CONTEXTS) - used;
  assign fill_idx = fill_r[CTX_W-1:0];
  assign disp_idx = disp_r[CTX_W-1:0];
  assign cpl_idx  = cpl_r[CTX_W-1:0];

  // ==========================================================================
  // Fetch
  // ==========================================================================

  pen_jobq_fetch u_fetch (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_cfg),
    .i_halt         (halted_r),
    .i_free         (free),
    .o_reserve      (reserve),
    .o_reserve_count(reserve_count),
    .o_sq_head      (sq_head),
    .o_rd_req_valid (o_rd_req_valid),
    .o_rd_req       (o_rd_req),
    .i_rd_req_ready (i_rd_req_ready),
    .i_rd_rsp_valid (i_rd_rsp_valid),
    .i_rd_rsp       (i_rd_rsp),
    .o_rd_rsp_ready (o_rd_rsp_ready),
    .o_fill_valid   (fill_valid),
    .o_fill_desc    (fill_desc),
    .o_fill_done    (fill_done),
    .o_fill_outcome (fill_outcome)
  );

  // ==========================================================================
  // Abort
  // ==========================================================================

  // An ABORT is evaluated in the cycle after its descriptor arrives, with
  // dispatch held for that cycle so that its target cannot start meanwhile.
  logic [SEQ_W-1:0] abort_target_dist;
  logic [SEQ_W-1:0] abort_self_dist;
  logic [CTX_W-1:0] abort_target_idx;
  logic [CTX_W-1:0] abort_self_idx;
  logic             abort_window;
  logic             abort_hit;
  logic             abort_coding;
  logic             abort_load;
  logic             abort_found;
  logic             fill_abort;
  logic             load_finish;

  assign abort_target_dist = abort_target_r - cpl_r;
  assign abort_self_dist = abort_seq_r - cpl_r;
  assign abort_target_idx = abort_target_r[CTX_W-1:0];
  assign abort_self_idx = abort_seq_r[CTX_W-1:0];
  assign abort_window = abort_pend_r && (abort_target_dist < abort_self_dist);
  assign abort_hit = abort_window && (ctx_state_r[abort_target_idx] == CTX_QUEUED);
  assign fill_abort = fill_valid && !fill_done && (fill_desc.opcode == OPC_ABORT);

  // A running target that finishes in the evaluation cycle counts as completed
  assign abort_coding = abort_window && (ctx_state_r[abort_target_idx] == CTX_RUN) &&
      coding_hold_r && (coding_ctx_r == abort_target_idx) && exec_stoppable && !exec_done;
  assign abort_load = abort_window && (ctx_state_r[abort_target_idx] == CTX_RUN) &&
      load_active && (load_ctx_r == abort_target_idx) && !load_finish;
  assign abort_found = abort_hit || abort_coding || abort_load;

  always_comb begin
    abort_pend_nxt   = fill_abort;
    abort_seq_nxt    = abort_seq_r;
    abort_target_nxt = abort_target_r;
    if (fill_abort) begin
      abort_seq_nxt    = fill_r;
      abort_target_nxt = fill_desc.target;
    end
  end

  // Stop of the running coding job
  logic coding_slot_lost;

  assign coding_slot_lost = i_slot_lost[o_job.profile] && coding_hold_r && exec_stoppable &&
      !exec_done;
  assign exec_stop = abort_coding || coding_slot_lost;
  assign exec_stop_outcome = abort_coding ? OUT_ABORTED : OUT_ECC_ERROR;

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  desc_t                   disp_desc;
  ctx_state_e              disp_state;
  logic       [PROF_W-1:0] disp_slot;
  logic                    disp_ready;
  logic                    disp_coding;
  logic                    disp_overlap;
  logic                    disp_skip;
  logic                    load_go;
  logic                    slot_loading;
  logic                    coding_ok;
  logic                    coding_go;
  logic                    coding_invalid;
  logic                    coding_bad;
  logic                    overlap_valid;
  logic                    overlap_done;
  logic                    overlap_bad;
  logic                    dispatch;

  assign disp_desc = ctx_desc_r[disp_idx];
  assign disp_state = ctx_state_r[disp_idx];
  assign disp_slot = disp_desc.profile;
  assign disp_ready = (disp_r != fill_r) && !halted_r && !abort_pend_r;
  assign disp_coding = (disp_desc.opcode == OPC_DECODE) || (disp_desc.opcode == OPC_ENCODE) ||
      (disp_desc.opcode == OPC_RESUME);
  assign disp_overlap = (disp_desc.opcode == OPC_RESUME) ||
      ((disp_desc.opcode == OPC_DECODE) && disp_desc.flags.keep);
  assign load_active = (ld_state_r != LD_IDLE);
  assign slot_loading = load_active && (load_cmd_r.slot == disp_slot);

  assign disp_skip = disp_ready && (disp_state == CTX_DONE);

  assign load_go = disp_ready && (disp_state == CTX_QUEUED) && (disp_desc.opcode == OPC_LOAD) &&
      !load_active && !(exec_busy && (o_job.profile == disp_slot));

  assign coding_ok = disp_ready && (disp_state == CTX_QUEUED) && disp_coding && !coding_hold_r &&
      !slot_loading;
  assign coding_go = coding_ok && i_prof[disp_slot].valid && (!disp_overlap || (overlap_done &&
      !overlap_bad));
  assign coding_invalid = coding_ok && !i_prof[disp_slot].valid;
  assign coding_bad = coding_ok && i_prof[disp_slot].valid && disp_overlap && overlap_done &&
      overlap_bad;

  assign dispatch = disp_skip || load_go || coding_go || coding_invalid || coding_bad;
  assign exec_start = coding_go;

  // Overlap checks of the job at the head of dispatch. They run while an
  // earlier coding job holds the datapath, and restart after a dispatch or
  // once a load of the slot has finished, because they need n and k.
  assign overlap_valid = (disp_r != fill_r) && (disp_state == CTX_QUEUED) && disp_overlap &&
      !slot_loading;

  pen_jobq_overlap u_overlap (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_valid  (overlap_valid),
    .i_restart(dispatch),
    .i_desc   (disp_desc),
    .i_prof   (i_prof[disp_slot]),
    .o_done   (overlap_done),
    .o_bad    (overlap_bad)
  );

  // ==========================================================================
  // Profile loader
  // ==========================================================================

  assign load_finish = (ld_state_r == LD_WAIT) && i_load_done;

  // The abort is held until the loader answers, which it does with ABORTED
  always_comb begin
    load_abort_nxt = load_abort_r;
    if (load_finish) begin
      load_abort_nxt = 1'b0;
    end else if (abort_load) begin
      load_abort_nxt = 1'b1;
    end
  end

  assign o_load_abort = load_abort_r;

  always_comb begin
    ld_state_nxt = ld_state_r;
    load_cmd_nxt = load_cmd_r;
    load_ctx_nxt = load_ctx_r;
    unique case (ld_state_r)
      LD_IDLE: begin
        if (load_go) begin
          load_cmd_nxt.slot       = disp_slot;
          load_cmd_nxt.image_addr = disp_desc.block_base;
          load_cmd_nxt.edge_base  = disp_desc.edge_base;
          load_cmd_nxt.ptr_base   = disp_desc.ptr_base;
          load_ctx_nxt            = disp_idx;
          ld_state_nxt            = LD_REQ;
        end
      end
      LD_REQ: begin
        if (i_load_ready) begin
          ld_state_nxt = LD_WAIT;
        end
      end
      LD_WAIT: begin
        if (i_load_done) begin
          ld_state_nxt = LD_IDLE;
        end
      end
      default: ld_state_nxt = LD_IDLE;
    endcase
  end

  assign o_load_valid = (ld_state_r == LD_REQ) && i_rst_n;
  assign o_load       = load_cmd_r;

  // ==========================================================================
  // Coding job
  // ==========================================================================

  pen_jobq_exec u_exec (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_start         (exec_start),
    .i_desc          (disp_desc),
    .i_seq           (disp_r),
    .i_prof          (i_prof[disp_slot]),
    .i_halt          (halted_r),
    .i_stop          (exec_stop),
    .i_stop_outcome  (exec_stop_outcome),
    .o_stoppable     (exec_stoppable),
    .o_abort         (o_abort),
    .o_busy          (exec_busy),
    .o_done          (exec_done),
    .o_outcome       (exec_outcome),
    .o_res           (exec_res),
    .o_job           (o_job),
    .o_phase         (exec_phase),
    .o_peel_start    (o_peel_start),
    .o_peel_locate   (o_peel_locate),
    .i_peel_done     (i_peel_done),
    .i_peel_sum      (i_peel_sum),
    .i_peel_loc      (i_peel_loc),
    .o_gfinv_start   (o_gfinv_start),
    .o_gfinv_locate  (o_gfinv_locate),
    .i_gfinv_done    (i_gfinv_done),
    .i_gfinv_res     (i_gfinv_res),
    .i_gfinv_loc     (i_gfinv_loc),
    .o_sched_start   (o_sched_start),
    .o_sched_phase   (o_sched_phase),
    .o_sched_failed  (o_sched_failed),
    .o_sched_unknown (o_sched_unknown),
    .i_sched_done    (i_sched_done),
    .i_sched_res     (i_sched_res),
    .o_state_clear   (o_state_clear),
    .o_state_load    (o_state_load),
    .o_state_save    (o_state_save),
    .o_state_save_cmd(o_state_save_cmd),
    .o_state_identity(o_state_identity),
    .i_state_done    (i_state_done),
    .i_state_res     (i_state_res),
    .i_state_info    (i_state_info),
    .i_resume_sum    (i_resume_sum)
  );

  // ==========================================================================
  // Halt after a record write error
  // ==========================================================================

  logic busy;
  logic idle;
  logic discard;

  assign busy = (alloc_r != cpl_r) || abort_pend_r || load_active || exec_busy || cpl_busy ||
      !i_axi_idle;
  assign idle = !i_cfg.enable && !busy;

  // Jobs left when every executor has stopped are dropped without a record
  assign discard = halted_r && (alloc_r != cpl_r) && (fill_r == alloc_r) && !abort_pend_r &&
      !load_active && !exec_busy && !cpl_busy;

  always_comb begin
    halted_nxt      = halted_r;
    clear_armed_nxt = clear_armed_r;
    if (ring_error) begin
      halted_nxt      = 1'b1;
      clear_armed_nxt = 1'b0;
    end else if (halted_r && clear_armed_r && i_cfg.enable) begin
      halted_nxt      = 1'b0;
      clear_armed_nxt = 1'b0;
    end else if (halted_r && idle) begin
      clear_armed_nxt = 1'b1;
    end
  end

  // ==========================================================================
  // Context table
  // ==========================================================================

  always_comb begin
    ctx_state_nxt   = ctx_state_r;
    ctx_desc_nxt    = ctx_desc_r;
    ctx_outcome_nxt = ctx_outcome_r;
    ctx_coded_nxt   = ctx_coded_r;
    ctx_stamp_nxt   = ctx_stamp_r;

    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      logic [CTX_W-1:0] reserve_offset;
      reserve_offset = CTX_W'(ctx) - alloc_r[CTX_W-1:0];

      if (reserve && (CTX_CNT_W'(reserve_offset) < reserve_count)) begin
        ctx_state_nxt[ctx] = CTX_FETCH;
      end

      if (fill_valid && (fill_idx == CTX_W'(ctx))) begin
        ctx_desc_nxt[ctx]    = fill_desc;
        ctx_state_nxt[ctx]   = fill_done ? CTX_DONE : CTX_QUEUED;
        ctx_outcome_nxt[ctx] = fill_outcome;
        ctx_coded_nxt[ctx]   = 1'b0;
      end

      if (abort_hit && (abort_target_idx == CTX_W'(ctx))) begin
        ctx_state_nxt[ctx]   = CTX_DONE;
        ctx_outcome_nxt[ctx] = OUT_ABORTED;
      end

      if (abort_pend_r && (abort_self_idx == CTX_W'(ctx))) begin
        ctx_state_nxt[ctx]   = CTX_DONE;
        ctx_outcome_nxt[ctx] = abort_found ? OUT_COMPLETE : OUT_NOT_FOUND;
      end

      if (dispatch && (disp_idx == CTX_W'(ctx))) begin
        ctx_stamp_nxt[ctx] = now;
        if (load_go || coding_go) begin
          ctx_state_nxt[ctx] = CTX_RUN;
        end
        if (coding_go) begin
          ctx_coded_nxt[ctx] = 1'b1;
        end
        if (coding_invalid) begin
          ctx_state_nxt[ctx]   = CTX_DONE;
          ctx_outcome_nxt[ctx] = OUT_PROFILE_INVAL;
        end
        if (coding_bad) begin
          ctx_state_nxt[ctx]   = CTX_DONE;
          ctx_outcome_nxt[ctx] = OUT_BAD_DESC;
        end
      end

      if (load_finish && (load_ctx_r == CTX_W'(ctx))) begin
        ctx_state_nxt[ctx]   = CTX_DONE;
        ctx_outcome_nxt[ctx] = i_load_outcome;
      end

      if (exec_done && (coding_ctx_r == CTX_W'(ctx))) begin
        ctx_state_nxt[ctx]   = CTX_DONE;
        ctx_outcome_nxt[ctx] = exec_outcome;
      end

      if ((rec_done && (cpl_idx == CTX_W'(ctx))) || discard) begin
        ctx_state_nxt[ctx] = CTX_FREE;
      end
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================

  // The increments are selected late, because their enables arrive late in
  // the cycle (a descriptor beat, a record response).
  always_comb begin
    alloc_nxt       = alloc_r + (reserve ? SEQ_W'(reserve_count) : '0);
    fill_nxt        = fill_valid ? fill_r + 1'b1 : fill_r;
    disp_nxt        = dispatch ? disp_r + 1'b1 : disp_r;
    cpl_nxt         = rec_done ? cpl_r + 1'b1 : cpl_r;
    coding_hold_nxt = coding_hold_r;
    coding_ctx_nxt  = coding_ctx_r;

    // o_job stays with the coding job until its record is written
    if (coding_go) begin
      coding_hold_nxt = 1'b1;
      coding_ctx_nxt  = disp_idx;
    end else if (rec_done && ctx_coded_r[cpl_idx]) begin
      coding_hold_nxt = 1'b0;
    end

    if (discard) begin
      fill_nxt        = alloc_r;
      disp_nxt        = alloc_r;
      cpl_nxt         = alloc_r;
      coding_hold_nxt = 1'b0;
    end
  end

  // ==========================================================================
  // Cycle count
  // ==========================================================================

  // The count is kept in two halves with the carry between them registered,
  // because a 32-bit increment in one cycle is the slowest path of the block.
  // The high half lags by one cycle after the low half wraps, so the pending
  // carry is added wherever the count is read.
  assign now = {cycles_high_r + CYCLE_HALF'(cycles_carry_r), cycles_low_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles_low_r   <= '0;
      cycles_high_r  <= '0;
      cycles_carry_r <= 1'b0;
    end else begin
      cycles_low_r   <= cycles_low_r + 1'b1;
      cycles_high_r  <= cycles_high_r + CYCLE_HALF'(cycles_carry_r);
      cycles_carry_r <= (cycles_low_r == '1);
    end
  end

  // ==========================================================================
  // Completion records
  // ==========================================================================

  // The start time of the oldest job is registered, selected by the next
  // completion pointer, so the record subtracts it from the count without
  // the context select in front.
  always_ff @(posedge i_clk) begin
    head_stamp_r <= ctx_stamp_nxt[cpl_nxt[CTX_W-1:0]];
  end

  always_comb begin
    rec         = '0;
    rec.seq     = cpl_r;
    rec.tag     = ctx_desc_r[cpl_idx].tag;
    rec.opcode  = ctx_desc_r[cpl_idx].opcode;
    rec.outcome = ctx_outcome_r[cpl_idx];
    rec.irq     = ctx_desc_r[cpl_idx].flags.irq;
    rec.cycles  = now - head_stamp_r;
    if (ctx_coded_r[cpl_idx]) begin
      rec.res = exec_res;
    end
  end

  // A context that dispatch has not yet passed has no start time
  assign rec_valid = (ctx_state_r[cpl_idx] == CTX_DONE) && (cpl_r != disp_r);

  pen_jobq_cpl u_cpl (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_cfg),
    .i_halt         (halted_r),
    .i_rec_valid    (rec_valid),
    .i_rec          (rec),
    .o_rec_done     (rec_done),
    .o_rec_seq      (rec_seq),
    .o_ring_error   (ring_error),
    .o_busy         (cpl_busy),
    .o_cq_head      (cq_head),
    .o_cq_phase     (cq_phase),
    .o_evt          (o_evt),
    .o_wr_req_valid (o_wr_req_valid),
    .o_wr_req       (o_wr_req),
    .i_wr_req_ready (i_wr_req_ready),
    .o_wr_beat_valid(o_wr_beat_valid),
    .o_wr_beat      (o_wr_beat),
    .i_wr_beat_ready(i_wr_beat_ready),
    .i_wr_rsp_valid (i_wr_rsp_valid),
    .i_wr_rsp       (i_wr_rsp)
  );

  // ==========================================================================
  // Status
  // ==========================================================================

  always_comb begin
    o_stat            = '0;
    o_stat.sq_head    = sq_head;
    o_stat.cq_head    = cq_head;
    o_stat.cq_phase   = cq_phase;
    o_stat.busy       = busy;
    o_stat.idle       = idle;
    o_stat.ring_error = halted_r;
    o_stat.contexts   = 4'(used);

    // The coding job stays shown until its record is written or discarded
    if (coding_hold_r) begin
      o_stat.job_valid   = 1'b1;
      o_stat.job_seq     = o_job.seq;
      o_stat.job_phase   = exec_busy ? exec_phase : JP_RECORD;
      o_stat.job_attempt = o_job.attempt;
    end
  end

  // Only jobs posted before the running load reserve their slot's ranges
  logic [CTX_W-1:0] load_offset;

  assign load_offset = load_ctx_r - cpl_idx;

  always_comb begin
    o_slot_busy = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      logic [CTX_W-1:0] offset;
      offset = CTX_W'(ctx) - cpl_idx;
      if (((ctx_state_r[ctx] == CTX_QUEUED) || (ctx_state_r[ctx] == CTX_RUN)) &&
          (offset < load_offset) &&
          ((ctx_desc_r[ctx].opcode == OPC_LOAD) || (ctx_desc_r[ctx].opcode == OPC_DECODE) ||
           (ctx_desc_r[ctx].opcode == OPC_ENCODE) || (ctx_desc_r[ctx].opcode == OPC_RESUME))) begin
        o_slot_busy[ctx_desc_r[ctx].profile] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Flops
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r        <= '0;
      fill_r         <= '0;
      disp_r         <= '0;
      cpl_r          <= '0;
      ctx_state_r    <= {CONTEXTS{CTX_FREE}};
      ctx_coded_r    <= '0;
      abort_pend_r   <= 1'b0;
      abort_seq_r    <= '0;
      abort_target_r <= '0;
      ld_state_r     <= LD_IDLE;
      load_ctx_r     <= '0;
      load_abort_r   <= 1'b0;
      coding_hold_r  <= 1'b0;
      coding_ctx_r   <= '0;
      halted_r       <= 1'b0;
      clear_armed_r  <= 1'b0;
    end else begin
      alloc_r        <= alloc_nxt;
      fill_r         <= fill_nxt;
      disp_r         <= disp_nxt;
      cpl_r          <= cpl_nxt;
      ctx_state_r    <= ctx_state_nxt;
      ctx_coded_r    <= ctx_coded_nxt;
      abort_pend_r   <= abort_pend_nxt;
      abort_seq_r    <= abort_seq_nxt;
      abort_target_r <= abort_target_nxt;
      ld_state_r     <= ld_state_nxt;
      load_ctx_r     <= load_ctx_nxt;
      load_abort_r   <= load_abort_nxt;
      coding_hold_r  <= coding_hold_nxt;
      coding_ctx_r   <= coding_ctx_nxt;
      halted_r       <= halted_nxt;
      clear_armed_r  <= clear_armed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_desc_r    <= ctx_desc_nxt;
    ctx_outcome_r <= ctx_outcome_nxt;
    ctx_stamp_r   <= ctx_stamp_nxt;
    load_cmd_r    <= load_cmd_nxt;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // assertions and their helpers, never synthesized
  // verilator coverage_off
  logic [CTX_CNT_W-1:0] running;
  logic [CTX_CNT_W-1:0] fill_dist;
  logic [CTX_CNT_W-1:0] disp_dist;

  assign fill_dist = CTX_CNT_W'(fill_r - cpl_r);
  assign disp_dist = CTX_CNT_W'(disp_r - cpl_r);

  always_comb begin
    running = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      running = running + CTX_CNT_W'(ctx_state_r[ctx] == CTX_RUN);
    end
  end

  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (16'(alloc_r - cpl_r) <= 16'(CONTEXTS)) && (disp_dist <= fill_dist) && (fill_dist <= used));

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx_assert
    logic [CTX_W-1:0] offset;
    assign offset = CTX_W'(ctx) - cpl_idx;

    // a context is free exactly when it lies outside the window of jobs
    a_ctx_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ctx_state_r[ctx] == CTX_FREE) == ((CTX_CNT_W'(offset) >= used)));

    a_ctx_fetch_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ctx_state_r[ctx] == CTX_FETCH) == ((CTX_CNT_W'(offset) >= fill_dist) &&
        (CTX_CNT_W'(offset) < used)));
  end

  a_fill_into_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_valid |-> (ctx_state_r[fill_idx] == CTX_FETCH) && (fill_r != alloc_r));

  a_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserve |-> (reserve_count <= free) && (ctx_state_r[alloc_r[CTX_W-1:0]] == CTX_FREE));

  a_two_executors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running <= CTX_CNT_W'(2));

  a_coding_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_busy |-> coding_hold_r && (ctx_state_r[coding_ctx_r] == CTX_RUN));

  a_load_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_active |-> (ctx_state_r[load_ctx_r] == CTX_RUN));

  a_head_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_valid |-> head_stamp_r == ctx_stamp_r[cpl_idx]);

  a_record_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_done |-> (rec_seq == cpl_r) && (ctx_state_r[cpl_idx] == CTX_DONE));

  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_load_valid && !i_load_ready |=> o_load_valid && $stable(
    o_load
  ));

  a_load_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_done |-> ld_state_r == LD_WAIT);

  a_exec_done_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_done |-> ctx_state_r[coding_ctx_r] == CTX_RUN);

  a_no_dispatch_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_r |-> !dispatch && !reserve);

  a_load_abort_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_abort |-> load_active);

  a_abort_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
    {abort_hit, abort_coding, abort_load}
  ));

  a_abort_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_pend_r |-> !fill_valid);

  // Cycle count against a plain 32-bit reference
  logic [CYCLE_W-1:0] cycles_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles_ref_r <= '0;
    end else begin
      cycles_ref_r <= cycles_ref_r + 1'b1;
    end
  end

  a_cycles_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) now == cycles_ref_r);

  a_cycles_carry_after_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cycles_carry_r |-> cycles_low_r == '0);

  // Running job status
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= i_rst_n;
  end

  a_job_status_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_stat.job_valid |-> (o_stat.job_seq == '0) && (o_stat.job_phase == JP_NONE) &&
      (o_stat.job_attempt == '0));

  a_job_status_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stat.job_valid |-> (o_stat.job_seq[CTX_W-1:0] == coding_ctx_r) &&
      ((ctx_state_r[coding_ctx_r] == CTX_RUN) || (ctx_state_r[coding_ctx_r] == CTX_DONE)));

  a_job_status_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stat.job_valid && (o_stat.job_phase == JP_RECORD) |->
      ((ctx_state_r[coding_ctx_r] == CTX_DONE) || exec_done) && !exec_busy);

  a_job_status_phase_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stat.job_valid |-> (o_stat.job_phase != JP_NONE) && (o_stat.job_phase <= JP_STATE_SAVE));

  // The state steps stand before the structure phase and before the record
  logic [4:0] phase_rank;
  logic [4:0] phase_rank_past_r;

  always_comb begin
    unique case (o_stat.job_phase)
      JP_STATE_CLEAR, JP_STATE_LOAD: phase_rank = 5'd1;
      JP_STATE_SAVE:                 phase_rank = 5'd19;
      default:                       phase_rank = {o_stat.job_phase, 1'b0};
    endcase
  end

  always_ff @(posedge i_clk) begin
    phase_rank_past_r <= phase_rank;
  end

  a_job_status_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && o_stat.job_valid && !$past(o_stat.job_valid) |->
      ((o_stat.job_phase == JP_STRUCTURE) || (o_stat.job_phase == JP_STATE_CLEAR) ||
       (o_stat.job_phase == JP_STATE_LOAD)) && (o_stat.job_attempt == '0));

  // The job leaves with its record or a discard, never from RECORD to another phase
  a_job_status_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && !o_stat.job_valid && $past(o_stat.job_valid) |->
      $past(rec_done) || $past(discard));

  a_job_status_ends_in_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && !o_stat.job_valid && $past(o_stat.job_valid) |->
      $past(o_stat.job_phase) == JP_RECORD);

  a_job_status_seq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && o_stat.job_valid && $past(o_stat.job_valid) |->
      o_stat.job_seq == $past(o_stat.job_seq));

  // Within an attempt the phase only increases
  // The load ahead of the marking phase of a RESUME is the one step back
  a_job_status_phase_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && o_stat.job_valid && $past(o_stat.job_valid) &&
      (o_stat.job_attempt == $past(o_stat.job_attempt)) |->
      (phase_rank >= phase_rank_past_r) ||
      (($past(o_stat.job_phase) == JP_DATA) && (o_stat.job_phase == JP_STATE_LOAD)));

  a_job_status_next_attempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && o_stat.job_valid && $past(o_stat.job_valid) &&
      (o_stat.job_attempt != $past(o_stat.job_attempt)) |->
      (o_stat.job_attempt == $past(o_stat.job_attempt) + 1'b1) &&
      ((o_stat.job_phase == JP_STRUCTURE) || (o_stat.job_phase == JP_STATE_LOAD)) &&
      (($past(o_stat.job_phase) == JP_DATA) || ($past(o_stat.job_phase) == JP_LOCATION)));

  a_job_status_record_attempts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stat.job_valid && (o_stat.job_phase == JP_RECORD) |->
      exec_res.attempts == 8'(o_stat.job_attempt) + 8'd1);

  a_job_status_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stat.job_valid |-> busy);

  // Dispatch of the jobs that the overlap checks hold
  a_overlap_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (coding_go || coding_bad) && disp_overlap |-> overlap_done);

  a_overlap_not_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coding_bad |-> disp_overlap);

  a_keep_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_valid && !fill_done && fill_desc.flags.keep && (fill_desc.opcode != OPC_LOAD) &&
      (fill_desc.opcode != OPC_ABORT) |-> (fill_desc.opcode != OPC_ENCODE) && !fill_desc.flags.check &&
      (fill_desc.scratch_slots != '0));

  // The state image unit answers only the job that holds the datapath
  a_state_start_coding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_state_clear || o_state_load || o_state_save |-> exec_busy && coding_hold_r);

  a_state_abort_not_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_abort |-> exec_phase != JP_STATE_SAVE);

  // A KEEP job that kept its outcome is recorded only with KEPT
  a_record_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_valid && ctx_coded_r[cpl_idx] && ctx_desc_r[cpl_idx].flags.keep && !halted_r &&
      ((rec.outcome == OUT_COMPLETE) || (rec.outcome == OUT_PARTIAL)) |-> rec.res.kept);

  a_check_decode_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_valid && !fill_done |-> !(fill_desc.flags.check && (fill_desc.opcode == OPC_ENCODE)));
  // verilator coverage_on
`endif

endmodule
