// ============================================================================
// pen_jobq_load_env.sv : pen_jobq with slot busy seen by the loader
// ============================================================================

// o_slot_busy is passed only while a load runs and every queued or running
// job posted before it is a DECODE, ENCODE or RESUME. The loader samples
// the vector only in its check state, which lies inside the load, and the
// job condition is p_load_earlier_coding of pen_jobq_sva, proved by the jobq
// tasks of the formal target. Outside these cycles the vector reads zero.
module pen_jobq_load_env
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
    input  sched_res_t                i_sched_res
);

  logic [PROFILES-1:0] slot_busy;

  pen_jobq u_jobq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .o_stat         (o_stat),
      .o_evt          (o_evt),
      .i_axi_idle     (i_axi_idle),
      .o_rd_req_valid (o_rd_req_valid),
      .o_rd_req       (o_rd_req),
      .i_rd_req_ready (i_rd_req_ready),
      .i_rd_rsp_valid (i_rd_rsp_valid),
      .i_rd_rsp       (i_rd_rsp),
      .o_rd_rsp_ready (o_rd_rsp_ready),
      .o_wr_req_valid (o_wr_req_valid),
      .o_wr_req       (o_wr_req),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_beat_valid(o_wr_beat_valid),
      .o_wr_beat      (o_wr_beat),
      .i_wr_beat_ready(i_wr_beat_ready),
      .i_wr_rsp_valid (i_wr_rsp_valid),
      .i_wr_rsp       (i_wr_rsp),
      .o_load_valid   (o_load_valid),
      .o_load         (o_load),
      .i_load_ready   (i_load_ready),
      .i_load_done    (i_load_done),
      .i_load_outcome (i_load_outcome),
      .o_load_abort   (o_load_abort),
      .o_slot_busy    (slot_busy),
      .i_prof         (i_prof),
      .i_slot_lost    (i_slot_lost),
      .o_job          (o_job),
      .o_abort        (o_abort),
      .o_peel_start   (o_peel_start),
      .o_peel_locate  (o_peel_locate),
      .i_peel_done    (i_peel_done),
      .i_peel_sum     (i_peel_sum),
      .i_peel_loc     (i_peel_loc),
      .o_gfinv_start  (o_gfinv_start),
      .o_gfinv_locate (o_gfinv_locate),
      .i_gfinv_done   (i_gfinv_done),
      .i_gfinv_res    (i_gfinv_res),
      .i_gfinv_loc    (i_gfinv_loc),
      .o_sched_start  (o_sched_start),
      .o_sched_phase  (o_sched_phase),
      .o_sched_failed (o_sched_failed),
      .o_sched_unknown(o_sched_unknown),
      .i_sched_done   (i_sched_done),
      .i_sched_res    (i_sched_res)
  );

  // ==========================================================================
  // Cycles in which the loader may sample the vector
  // ==========================================================================

  logic [CTX_W-1:0] load_pos;
  logic             earlier_coding;

  assign load_pos = u_jobq.load_ctx_r - u_jobq.cpl_r[CTX_W-1:0];

  always_comb begin
    earlier_coding = 1'b1;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      logic [CTX_W-1:0] pos;
      pos = CTX_W'(ctx) - u_jobq.cpl_r[CTX_W-1:0];
      if ((pos < load_pos) &&
          ((u_jobq.ctx_state_r[ctx] == CTX_QUEUED) || (u_jobq.ctx_state_r[ctx] == CTX_RUN)) &&
          (u_jobq.ctx_desc_r[ctx].opcode != OPC_DECODE) &&
          (u_jobq.ctx_desc_r[ctx].opcode != OPC_ENCODE) &&
          (u_jobq.ctx_desc_r[ctx].opcode != OPC_RESUME)) begin
        earlier_coding = 1'b0;
      end
    end
  end

  assign o_slot_busy = slot_busy & {PROFILES{(u_jobq.ld_state_r != LD_IDLE) && earlier_coding}};

endmodule
