// ============================================================================
// pen_cover.sv : cover points of the top-level test plan
// ============================================================================

// Bound into pen_top by the coverage build. Ports connect by name to the
// nets of pen_top. The few signals inside a unit are named hierarchically,
// so a renamed signal stops the build rather than losing its point.
module pen_cover
  import pen_pkg::*;
  import pen_jobq_pkg::*;
(
  input logic                                   i_clk,
  input logic                                   i_rst_n,
  input logic                                   i_psel,
  input logic                                   o_arvalid,
  input logic                                   i_arready,
  input logic                                   i_rvalid,
  input logic                                   o_rready,
  input logic                                   i_rlast,
  input cfg_t                                   cfg,
  input jq_stat_t                               jq_stat,
  input jq_evt_t                                jq_evt,
  input logic       [                   23:0]   scrub_interval,
  input logic       [           RD_PORTS-1:0]   rd_rsp_valid,
  input rd_rsp_t    [           RD_PORTS-1:0]   rd_rsp,
  input logic       [           RD_PORTS-1:0]   rd_rsp_ready,
  input logic       [           RD_PORTS-1:0]   rd_req_valid,
  input logic       [           RD_PORTS-1:0]   rd_req_ready,
  input logic       [           WR_PORTS-1:0]   wr_req_valid,
  input wr_req_t    [           WR_PORTS-1:0]   wr_req,
  input logic       [           WR_PORTS-1:0]   wr_req_ready,
  input logic       [           WR_PORTS-1:0]   wr_rsp_valid,
  input wr_rsp_t                                wr_rsp,
  input logic                                   load_valid,
  input load_cmd_t                              load_cmd,
  input logic                                   load_ready,
  input logic                                   load_done,
  input outcome_e                               load_outcome,
  input logic                                   load_abort,
  input logic       [           PROFILES-1:0]   slot_lost,
  input logic       [           PROFILES-1:0]   prof_valid,
  input job_t                                   job,
  input logic                                   datapath_abort,
  input logic                                   peel_start,
  input logic                                   peel_done,
  input peel_sum_t                              peel_sum,
  input logic                                   sched_start,
  input phase_e                                 sched_phase,
  input logic                                   sched_done,
  input logic                                   gfinv_start,
  input logic                                   gfinv_done,
  input logic                                   inact_cmd_valid,
  input logic                                   inact_cmd_ready,
  input logic                                   dense_row_valid,
  input logic                                   dense_row_ready,
  input logic                                   crc_fail_valid,
  input logic       [ECC_SRCS-1:0][ECC_CNT_W-1:0] ecc_ce,
  input logic       [ECC_SRCS-1:0][ECC_CNT_W-1:0] ecc_ue
);

  // ==========================================================================
  // Phase and traffic trackers
  // ==========================================================================

  localparam int unsigned OUT_W = 5;
  localparam int unsigned STATE_CHECKS = 17;
  localparam int unsigned FORM_CHECKS = 3;

  logic             reset_prev_r;
  logic [OUT_W-1:0] reads_out_r;
  logic             in_load_r;
  logic             in_peel_r;
  logic             in_gfinv_r;
  logic             in_sched_r;
  logic             in_record_r;
  logic [      3:0] eras_out_r;
  logic             inact_job_r;
  logic             abort_seen_r;
  logic             cq_full_seen_r;
  logic [RING_W-1:0] sq_head_r;
  logic             locating_r;
  logic             loc_stopped_r;
  logic             cq_phase_r;
  logic             sq_reset_r;
  logic             cq_reset_r;

  logic             ar_fire;
  logic             r_last_fire;
  logic             cpl_req;
  logic             eras_req;
  logic             eras_last;
  logic [RING_W-1:0] cq_mask;
  logic             cq_full;
  logic             rs_job;
  logic             check_end;
  logic             loc_done;
  logic             rs_locating_r;
  logic             rs_loc_stopped_r;
  logic             rs_loc_done;
  logic             save_clean;
  logic             load_decide;
  logic [ FORM_CHECKS-1:0] form_ok;
  logic [STATE_CHECKS-1:0] check_failed;
  logic             resume_peel_end;
  logic             resume_peel_error;

  assign ar_fire     = o_arvalid && i_arready;
  assign r_last_fire = i_rvalid && o_rready && i_rlast;
  assign cpl_req     = wr_req_valid[WRP_CPL] && wr_req_ready[WRP_CPL];
  assign eras_req    = rd_req_valid[RDP_ERAS] && rd_req_ready[RDP_ERAS];
  assign eras_last   = rd_rsp_valid[RDP_ERAS] && rd_rsp_ready[RDP_ERAS] && rd_rsp[RDP_ERAS].last;
  assign cq_mask     = RING_W'((1 << cfg.cq_log2) - 1);
  assign cq_full     = ((jq_stat.cq_head + RING_W'(1)) & cq_mask) == (cfg.cq_tail & cq_mask);
  assign rs_job      = (job.kind == KIND_RS);

  // CHECK decoding, from the ports of pen_jobq
  assign check_end   = sched_done && (sched_phase == PH_DATA) && job.flags.check &&
                       u_jobq.i_sched_res.check_error && !u_jobq.i_sched_res.crc_error;
  assign loc_done    = locating_r && u_jobq.i_peel_done;
  assign rs_loc_done = rs_locating_r && u_jobq.i_gfinv_done;

  // type-II hybrid ARQ, from pen_state and the phase sequencer of pen_jobq
  assign save_clean   = u_state.u_save.o_done && !u_state.u_save.clear_r &&
                        !u_state.u_save.bus_error_r && !u_state.u_save.ecc_error_r;
  assign load_decide = (u_state.u_load.state_r == pen_state_pkg::LD_DECIDE) && !u_state.u_load.stop;

  // An image that was never written fails most checks at once. A check
  // therefore counts only on an image whose magic, version and kind pass,
  // and each of these three only when the other two pass.
  assign form_ok = u_state.u_load.check_ok_r[FORM_CHECKS-1:0];

  always_comb begin
    for (int check = 0; check < STATE_CHECKS; check++) begin
      if (check < FORM_CHECKS) begin
        check_failed[check] = load_decide && (form_ok == ~FORM_CHECKS'(1 << check));
      end else begin
        check_failed[check] = load_decide && (&form_ok) && !u_state.u_load.check_ok_r[check];
      end
    end
  end

  assign resume_peel_end   = (u_jobq.u_exec.state_r == EX_PEEL) && u_jobq.u_exec.i_peel_done &&
                             u_jobq.u_exec.resume;
  assign resume_peel_error = u_jobq.u_exec.i_halt || u_jobq.u_exec.stopping ||
                             u_jobq.u_exec.i_peel_sum.bus_error || u_jobq.u_exec.i_peel_sum.ecc_error ||
                             u_jobq.u_exec.i_resume_sum.bus_error ||
                             u_jobq.u_exec.i_resume_sum.ecc_error;

  always_ff @(posedge i_clk) begin
    reset_prev_r <= !i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_out_r    <= '0;
      in_load_r      <= 1'b0;
      in_peel_r      <= 1'b0;
      in_gfinv_r     <= 1'b0;
      in_sched_r     <= 1'b0;
      in_record_r    <= 1'b0;
      eras_out_r     <= '0;
      inact_job_r    <= 1'b0;
      abort_seen_r   <= 1'b0;
      cq_full_seen_r <= 1'b0;
      sq_head_r      <= '0;
      locating_r     <= 1'b0;
      loc_stopped_r  <= 1'b0;
      rs_locating_r  <= 1'b0;
      rs_loc_stopped_r <= 1'b0;
      cq_phase_r     <= 1'b1;
      sq_reset_r     <= 1'b0;
      cq_reset_r     <= 1'b0;
    end else begin
      reads_out_r <= reads_out_r + OUT_W'(ar_fire) - OUT_W'(r_last_fire);
      if (load_valid && load_ready) in_load_r <= 1'b1;
      else if (load_done) in_load_r <= 1'b0;
      if (peel_start) in_peel_r <= 1'b1;
      else if (peel_done) in_peel_r <= 1'b0;
      if (gfinv_start) in_gfinv_r <= 1'b1;
      else if (gfinv_done) in_gfinv_r <= 1'b0;
      if (sched_start) in_sched_r <= 1'b1;
      else if (sched_done) in_sched_r <= 1'b0;
      if (cpl_req) in_record_r <= 1'b1;
      else if (wr_rsp_valid[WRP_CPL]) in_record_r <= 1'b0;
      eras_out_r <= eras_out_r + 4'(eras_req) - 4'(eras_last);
      if (peel_done) inact_job_r <= (peel_sum.inactivations != '0);
      if (datapath_abort) abort_seen_r <= 1'b1;
      if (cq_full) cq_full_seen_r <= 1'b1;
      if (u_jobq.o_peel_locate) locating_r <= 1'b1;
      else if (u_jobq.i_peel_done) locating_r <= 1'b0;
      if (u_jobq.o_peel_locate) loc_stopped_r <= 1'b0;
      else if (locating_r && datapath_abort) loc_stopped_r <= 1'b1;
      if (u_jobq.o_gfinv_locate) rs_locating_r <= 1'b1;
      else if (u_jobq.i_gfinv_done) rs_locating_r <= 1'b0;
      if (u_jobq.o_gfinv_locate) rs_loc_stopped_r <= 1'b0;
      else if (rs_locating_r && datapath_abort) rs_loc_stopped_r <= 1'b1;
      sq_head_r  <= jq_stat.sq_head;
      cq_phase_r <= jq_stat.cq_phase;
      sq_reset_r <= cfg.sq_reset;
      cq_reset_r <= cfg.cq_reset;
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

`define PEN_COVER(name, expr) \
  name : cover property (@(posedge i_clk) (expr));

`define PEN_COVER_RUN(name, expr) \
  name : cover property (@(posedge i_clk) disable iff (!i_rst_n) (expr));

  // registers and rings
  `PEN_COVER(c_apb_after_reset, reset_prev_r && i_rst_n && i_psel)
  `PEN_COVER_RUN(c_sq_wrap, (sq_head_r != '0) && (jq_stat.sq_head == '0) && !sq_reset_r && !cfg.sq_reset)
  `PEN_COVER_RUN(c_cq_phase_flip, (cq_phase_r != jq_stat.cq_phase) && !cq_reset_r && !cfg.cq_reset)
  `PEN_COVER_RUN(c_cq_full, cq_full && cfg.enable)
  `PEN_COVER_RUN(c_cq_released, cq_full_seen_r && !cq_full && jq_stat.busy)
  `PEN_COVER_RUN(c_record_cross_4k,
                 cpl_req && (wr_req[WRP_CPL].addr[11:0] == 12'hFF0) &&
                 (((wr_req[WRP_CPL].addr - cfg.cq_base) & ADDR_W'(31)) == '0))

  // descriptor and image rules
  `PEN_COVER_RUN(c_desc_opcode, u_jobq.u_fetch.o_fill_valid && !u_jobq.u_fetch.opcode_known)
  `PEN_COVER_RUN(c_desc_size, u_jobq.u_fetch.o_fill_valid && u_jobq.u_fetch.coding && u_jobq.u_fetch.size_bad)
  `PEN_COVER_RUN(c_desc_stride, u_jobq.u_fetch.o_fill_valid && u_jobq.u_fetch.coding && u_jobq.u_fetch.stride_bad)
  `PEN_COVER_RUN(c_desc_align, u_jobq.u_fetch.o_fill_valid && u_jobq.u_fetch.coding && u_jobq.u_fetch.align_bad)
  `PEN_COVER_RUN(c_desc_load_align, u_jobq.u_fetch.o_fill_valid && u_jobq.u_fetch.load && u_jobq.u_fetch.desc_bad)
  `PEN_COVER_RUN(c_image_invalid, load_done && (load_outcome == OUT_PROFILE_INVAL))
  `PEN_COVER_RUN(c_pool_conflict, load_done && (load_outcome == OUT_POOL_CONFLICT))
  `PEN_COVER_RUN(c_load_beside_job, in_load_r && (in_peel_r || in_gfinv_r || in_sched_r))
  `PEN_COVER_RUN(c_reload_in_place, load_valid && load_ready && prof_valid[load_cmd.slot])

  // structure phase outcomes
  `PEN_COVER_RUN(c_no_erasures, peel_done && !rs_job && (peel_sum.erased == '0))
  `PEN_COVER_RUN(c_peeling_stops, peel_done && peel_sum.stalled)
  `PEN_COVER_RUN(c_rank_deficient, peel_done && (peel_sum.rank < peel_sum.inactivations))
  `PEN_COVER_RUN(c_free_with_determined,
                 peel_done && (peel_sum.rank < peel_sum.inactivations) && (peel_sum.resolved != '0))
  `PEN_COVER_RUN(c_inact_128, peel_done && !peel_sum.cap_inact && (peel_sum.inactivations == INACT_W'(128)))
  `PEN_COVER_RUN(c_inact_129, peel_done && peel_sum.cap_inact)
  `PEN_COVER_RUN(c_cap_erasures, peel_done && peel_sum.cap_erasures)
  `PEN_COVER_RUN(c_more_erased_than_parity,
                 peel_done && !rs_job && (peel_sum.erased > job.m) && (peel_sum.rank < peel_sum.inactivations))

  // RS
  `PEN_COVER_RUN(c_rs_no_erasures, peel_done && rs_job && (peel_sum.erased == '0))
  `PEN_COVER_RUN(c_rs_parity_count, peel_done && rs_job && (peel_sum.erased == job.m))
  `PEN_COVER_RUN(c_rs_beyond_parity, peel_done && rs_job && (peel_sum.erased == job.m + CNT_W'(1)))

  // units exercised at the top level
  `PEN_COVER_RUN(c_top_inact, inact_cmd_valid && inact_cmd_ready)
  `PEN_COVER_RUN(c_top_dense, dense_row_valid && dense_row_ready)
  `PEN_COVER_RUN(c_top_gfinv, gfinv_done && in_gfinv_r)
  `PEN_COVER_RUN(c_top_scrub_read, ecc_ce[ECC_SCRUB] != '0)

  // CRC and memory ordering
  `PEN_COVER_RUN(c_crc_last_read, crc_fail_valid && (reads_out_r == '0))
  `PEN_COVER_RUN(c_crc_redecode, peel_start && (job.attempt != '0))
  `PEN_COVER_RUN(c_fence_hold, u_xeng.u_fence.o_hit)

  // error responses on each requester
  `PEN_COVER_RUN(c_err_desc, rd_rsp_valid[RDP_DESC] && rd_rsp[RDP_DESC].bus_error)
  `PEN_COVER_RUN(c_err_load, rd_rsp_valid[RDP_LOAD] && rd_rsp[RDP_LOAD].bus_error)
  `PEN_COVER_RUN(c_err_erasure, rd_rsp_valid[RDP_ERAS] && rd_rsp[RDP_ERAS].bus_error)
  `PEN_COVER_RUN(c_err_data_read, rd_rsp_valid[RDP_DATA] && rd_rsp[RDP_DATA].bus_error)
  `PEN_COVER_RUN(c_err_record, wr_rsp_valid[WRP_CPL] && wr_rsp.bus_error)
  `PEN_COVER_RUN(c_err_data_write, wr_rsp_valid[WRP_DATA] && wr_rsp.bus_error)

  // abort of the running job
  `PEN_COVER_RUN(c_abort_16_reads, datapath_abort && (reads_out_r == OUT_W'(16)))
  `PEN_COVER_RUN(c_reads_16_after_abort, abort_seen_r && !datapath_abort && (reads_out_r == OUT_W'(16)))
  `PEN_COVER_RUN(c_abort_structure, datapath_abort && (in_peel_r || in_gfinv_r))
  `PEN_COVER_RUN(c_abort_data, datapath_abort && in_sched_r && (sched_phase == PH_DATA))
  `PEN_COVER_RUN(c_abort_commit, datapath_abort && in_sched_r && (sched_phase == PH_COMMIT))
  `PEN_COVER_RUN(c_abort_bitmap_read, datapath_abort && (eras_out_r != '0))
  `PEN_COVER_RUN(c_abort_load, load_abort && in_load_r)
  `PEN_COVER_RUN(c_abort_record, jq_evt.done && (jq_evt.outcome == OUT_ABORTED))

  // reset in each job phase, sampled in the first reset cycle
  `PEN_COVER(c_reset_load, !i_rst_n && !reset_prev_r && in_load_r)
  `PEN_COVER(c_reset_bitmap_read, !i_rst_n && !reset_prev_r && (eras_out_r != '0))
  `PEN_COVER(c_reset_structure, !i_rst_n && !reset_prev_r && in_peel_r)
  `PEN_COVER(c_reset_inversion, !i_rst_n && !reset_prev_r && in_gfinv_r)
  `PEN_COVER(c_reset_data, !i_rst_n && !reset_prev_r && in_sched_r && (reads_out_r == OUT_W'(16)))
  `PEN_COVER(c_reset_dense_step, !i_rst_n && !reset_prev_r && in_sched_r && inact_job_r)
  `PEN_COVER(c_reset_commit, !i_rst_n && !reset_prev_r && in_sched_r && (sched_phase == PH_COMMIT))
  `PEN_COVER(c_reset_record, !i_rst_n && !reset_prev_r && in_record_r)

  // SEC-DED, one corrected and one uncorrectable word a source
  `PEN_COVER_RUN(c_ce_axi, ecc_ce[ECC_AXI] != '0)
  `PEN_COVER_RUN(c_ue_axi, ecc_ue[ECC_AXI] != '0)
  `PEN_COVER_RUN(c_ce_codemem, ecc_ce[ECC_CODEMEM] != '0)
  `PEN_COVER_RUN(c_ue_codemem, ecc_ue[ECC_CODEMEM] != '0)
  `PEN_COVER_RUN(c_ce_peel, ecc_ce[ECC_PEEL] != '0)
  `PEN_COVER_RUN(c_ue_peel, ecc_ue[ECC_PEEL] != '0)
  `PEN_COVER_RUN(c_ce_xeng, ecc_ce[ECC_XENG] != '0)
  `PEN_COVER_RUN(c_ue_xeng, ecc_ue[ECC_XENG] != '0)
  `PEN_COVER_RUN(c_ce_inact, ecc_ce[ECC_INACT] != '0)
  `PEN_COVER_RUN(c_ue_inact, ecc_ue[ECC_INACT] != '0)
  `PEN_COVER_RUN(c_ce_gfinv, ecc_ce[ECC_GFINV] != '0)
  `PEN_COVER_RUN(c_ue_gfinv, ecc_ue[ECC_GFINV] != '0)
  `PEN_COVER_RUN(c_ue_bitmap_phase, (ecc_ue[ECC_PEEL] != '0) && in_sched_r && (sched_phase == PH_BITMAP))

  // CHECK decoding
  `PEN_COVER_RUN(c_loc_one, loc_done && (u_jobq.i_peel_loc.match == LOC_ONE))
  `PEN_COVER_RUN(c_loc_none,
                 loc_done && (u_jobq.i_peel_loc.match == LOC_NONE) && !u_jobq.i_peel_loc.ecc_error &&
                 !loc_stopped_r && !datapath_abort)
  `PEN_COVER_RUN(c_loc_many, loc_done && (u_jobq.i_peel_loc.match == LOC_MANY))
  `PEN_COVER_RUN(c_check_early_end, check_end && !job.flags.trailers && (job.seg_size > SIZE_W'(256)))
  `PEN_COVER_RUN(c_check_early_end_trailers, check_end && job.flags.trailers && (job.seg_size > SIZE_W'(256)))
  `PEN_COVER_RUN(c_check_retry_limit, check_end && (job.attempt == job.retry_limit))
  `PEN_COVER_RUN(c_abort_check_pass, datapath_abort && in_sched_r && (sched_phase == PH_DATA) && job.flags.check)
  `PEN_COVER_RUN(c_abort_location, datapath_abort && locating_r)
  `PEN_COVER(c_reset_location, !i_rst_n && !reset_prev_r && locating_r)

  // CHECK decoding of RS profiles
  `PEN_COVER_RUN(c_rs_loc_one, rs_loc_done && (u_jobq.i_gfinv_loc.match == LOC_ONE))
  `PEN_COVER_RUN(c_rs_loc_none,
                 rs_loc_done && (u_jobq.i_gfinv_loc.match != LOC_ONE) && !u_jobq.i_gfinv_loc.ecc_error &&
                 !rs_loc_stopped_r && !datapath_abort)
  `PEN_COVER_RUN(c_rs_small_residual, check_end && rs_job && (u_jobq.i_gfinv_res.residual <= RS_RES_W'(2)))
  `PEN_COVER_RUN(c_rs_check_no_erasures,
                 sched_start && (sched_phase == PH_DATA) && rs_job && job.flags.check && (peel_sum.erased == '0))
  `PEN_COVER_RUN(c_rs_check_early_end, check_end && rs_job && !job.flags.trailers && (job.seg_size > SIZE_W'(256)))
  `PEN_COVER_RUN(c_rs_check_early_end_trailers,
                 check_end && rs_job && job.flags.trailers && (job.seg_size > SIZE_W'(256)))
  `PEN_COVER_RUN(c_rs_abort_location, datapath_abort && rs_locating_r)

  // ring-error halt and errors at the end of single phases of a coding job
  `PEN_COVER_RUN(c_halt_structure_end,
                 (u_jobq.u_exec.state_r == EX_PEEL) && u_jobq.u_exec.i_peel_done && u_jobq.u_exec.i_halt &&
                 !rs_job)
  `PEN_COVER_RUN(c_halt_scratch, (u_jobq.u_exec.state_r == EX_CHECK) && u_jobq.u_exec.i_halt)
  `PEN_COVER_RUN(c_halt_mark,
                 (u_jobq.u_exec.state_r == EX_MARK) && u_jobq.u_exec.i_peel_done && u_jobq.u_exec.i_halt)
  `PEN_COVER_RUN(c_commit_bus_error,
                 (u_jobq.u_exec.state_r == EX_COMMIT) && u_jobq.u_exec.i_sched_done && !u_jobq.u_exec.i_halt &&
                 u_jobq.u_exec.i_sched_res.bus_error)
  `PEN_COVER_RUN(c_commit_ecc_error,
                 (u_jobq.u_exec.state_r == EX_COMMIT) && u_jobq.u_exec.i_sched_done && !u_jobq.u_exec.i_halt &&
                 !u_jobq.u_exec.i_sched_res.bus_error && u_jobq.u_exec.i_sched_res.ecc_error)

  // RS CHECK DECODE that lost only parity, ended after the inversion without a scratch slot
  `PEN_COVER_RUN(c_rs_check_parity_no_scratch,
                 (u_jobq.u_exec.state_r == EX_GFINV) && u_jobq.u_exec.i_gfinv_done && job.flags.check &&
                 u_jobq.u_exec.parity_only && (job.scratch_slots == '0) && u_jobq.u_exec.i_gfinv_res.ok &&
                 !u_jobq.u_exec.i_gfinv_res.ecc_error && u_jobq.u_exec.bitmap_go)

  // scrubber
  `PEN_COVER_RUN(c_scrub_write_back,
                 u_codemem.scrub_we &&
                 (u_codemem.scrub_col_gnt || u_codemem.scrub_row_gnt || u_codemem.scrub_ptr_gnt))
  `PEN_COVER_RUN(c_scrub_during_load, in_load_r && (scrub_interval != '0))
  `PEN_COVER_RUN(c_scrub_slot_lost, (slot_lost != '0) && in_sched_r)

  // type-II hybrid ARQ, from the records
  `PEN_COVER_RUN(c_harq_bad_state, jq_evt.done && (jq_evt.outcome == outcome_e'(8'h0C)))
  `PEN_COVER_RUN(c_harq_resume_complete, jq_evt.done && jq_evt.resume && (jq_evt.outcome == OUT_COMPLETE))

  // images written without error, by kind
  `PEN_COVER_RUN(c_harq_save_elim, save_clean && (u_state.u_save.kind_r == STATE_ELIM))
  `PEN_COVER_RUN(c_harq_save_erasures, save_clean && (u_state.u_save.kind_r == STATE_ERASURES))

  // checks of state-in, from the compare registers of pen_state_load
  `PEN_COVER_RUN(c_harq_bad_magic, check_failed[0])
  `PEN_COVER_RUN(c_harq_bad_version, check_failed[1])
  `PEN_COVER_RUN(c_harq_bad_kind, check_failed[2])
  `PEN_COVER_RUN(c_harq_bad_elim_rs, check_failed[3])
  `PEN_COVER_RUN(c_harq_bad_profile, check_failed[4])
  `PEN_COVER_RUN(c_harq_bad_identity, check_failed[5])
  `PEN_COVER_RUN(c_harq_bad_n, check_failed[6])
  `PEN_COVER_RUN(c_harq_bad_k, check_failed[7])
  `PEN_COVER_RUN(c_harq_bad_seg_size, check_failed[8])
  `PEN_COVER_RUN(c_harq_bad_stride, check_failed[9])
  `PEN_COVER_RUN(c_harq_bad_block_base, check_failed[10])
  `PEN_COVER_RUN(c_harq_bad_scratch_base, check_failed[11])
  `PEN_COVER_RUN(c_harq_bad_flags, check_failed[12])
  `PEN_COVER_RUN(c_harq_bad_body_beats, check_failed[13])
  `PEN_COVER_RUN(c_harq_bad_gen_word, check_failed[14])
  `PEN_COVER_RUN(c_harq_bad_gen_crc, check_failed[15])
  `PEN_COVER_RUN(c_harq_bad_gen_zero, check_failed[16])
  `PEN_COVER_RUN(c_harq_bad_image_crc,
                 (u_state.u_load.state_r == pen_state_pkg::LD_END) && u_state.u_load.finish &&
                 (u_state.u_load.i_crc != u_state.u_load.hdr.crc))

  // structure phase of a RESUME
  `PEN_COVER_RUN(c_harq_resume_retry, resume_peel_end && (u_jobq.u_exec.job_r.attempt != '0))
  `PEN_COVER_RUN(c_harq_resume_nothing,
                 resume_peel_end && !resume_peel_error &&
                 (u_jobq.u_exec.elim ?
                  ((u_jobq.u_exec.i_resume_sum.new_pivots == '0) &&
                   (u_jobq.u_exec.i_resume_sum.determined == '0)) :
                  (u_jobq.u_exec.i_peel_sum.resolved == '0)))
  `PEN_COVER_RUN(c_harq_outside_open_elim,
                 u_peel.u_resume.arrive_take && !u_peel.u_resume.word_head.failed &&
                 !u_peel.u_resume.open)
  `PEN_COVER_RUN(c_harq_outside_open_erasures,
                 u_peel.u_intake.intake_go && u_peel.u_intake.i_erasures && !u_peel.u_intake.decode &&
                 u_peel.u_intake.arrived && !u_peel.u_intake.old_erased)

`undef PEN_COVER
`undef PEN_COVER_RUN

  logic unused;
  assign unused = ^{rd_rsp, job};

endmodule
