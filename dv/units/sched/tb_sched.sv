// ============================================================================
// tb_sched.sv : flat-port harness shell around pen_sched
// ============================================================================

module tb_sched
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job
    input  logic [         7:0] i_opcode,
    input  logic [         7:0] i_kind,
    input  logic                i_trailers,
    input  logic                i_restore_parity,
    input  logic                i_keep,
    input  logic [   CNT_W-1:0] i_n,
    input  logic [   CNT_W-1:0] i_k,
    input  logic [  SIZE_W-1:0] i_seg_size,
    input  logic [STRIDE_W-1:0] i_stride,
    input  logic [  ADDR_W-1:0] i_block_base,
    input  logic [  ADDR_W-1:0] i_scratch_base,
    input  logic [         1:0] i_phase,
    input  logic                i_start,
    input  logic                i_abort,
    output logic                o_done,
    output logic                o_ecc_error,

    // structure phase summary
    input logic [  CNT_W-1:0] i_erased,
    input logic [    REC_W:0] i_rec_len,
    input logic [    REC_W:0] i_rec_first,
    input logic [INACT_W-1:0] i_inactivations,
    input logic [INACT_W-1:0] i_rank,

    // loaded image and RESUME result
    input logic     [        7:0] i_state_kind,
    input logic     [  CNT_W-1:0] i_state_erased,
    input logic     [  CNT_W-1:0] i_arrivals,
    input logic     [INACT_W-1:0] i_new_pivots,
    input logic     [  CNT_W-1:0] i_touched,
    input gf2_vec_t               i_pivots,

    // record reads
    output logic             o_rec_req_valid,
    output logic [REC_W-1:0] o_rec_req,
    input  logic             i_rec_req_ready,
    input  logic             i_rec_rsp_valid,
    input  logic [IDX_W-1:0] i_rec_var,
    input  logic [IDX_W-1:0] i_rec_chk,
    input  logic             i_rec_ecc,

    // variable state reads
    output logic             o_var_req_valid,
    output logic [IDX_W-1:0] o_var_req,
    input  logic             i_var_req_ready,
    input  logic             i_var_rsp_valid,
    input  logic             i_var_erased,
    input  logic             i_var_resolved,
    input  logic             i_var_inactive,
    input  logic             i_var_zero_vec,
    input  logic [ORD_W-1:0] i_var_ordinal,
    input  logic [REC_W-1:0] i_var_rec_index,
    input  logic             i_var_ecc,

    // elimination result queries
    output logic                 o_dq_valid,
    output logic     [COL_W-1:0] o_dq_index,
    input  logic                 i_dq_rsp_valid,
    input  logic                 i_dq_pivot,
    input  logic                 i_dq_determined,
    input  logic     [IDX_W-1:0] i_dq_var,
    input  gf2_vec_t             i_dq_transform,
    input  logic     [IDX_W-1:0] i_dq_src_check,

    // row list lookups
    output logic             o_row_req_valid,
    output logic [IDX_W-1:0] o_row_req_index,
    input  logic             i_row_req_ready,
    input  logic             i_row_rsp_valid,
    input  logic [IDX_W-1:0] i_row_index,
    input  logic             i_row_last,
    input  logic             i_row_empty,
    output logic             o_row_rsp_ready,

    // vector reads
    output logic                  o_vr_valid,
    output logic     [IORD_W-1:0] o_vr_ordinal,
    input  logic                  i_vr_ready,
    input  logic                  i_vr_rsp_valid,
    input  gf2_vec_t              i_vr_rsp,
    input  logic                  i_vr_rsp_ecc,

    // recovery matrix reads
    output logic                  o_m_req_valid,
    output logic [  RS_COL_W-1:0] o_m_column,
    output logic [  RS_GRP_W-1:0] o_m_group,
    input  logic                  i_m_rsp_valid,
    input  logic [LANES*GF_W-1:0] i_m_coef,
    input  logic                  i_m_ecc,

    // symbol operations
    output logic                    o_op_valid,
    output logic [             2:0] o_op_kind,
    output logic [      ADDR_W-1:0] o_op_addr,
    output logic [      ADDR_W-1:0] o_op_dest,
    output logic [     BEATS_W-1:0] o_op_beats,
    output logic [       IDX_W-1:0] o_op_seg,
    output logic [    STRIPE_W-1:0] o_op_stripe,
    output logic                    o_op_crc,
    output logic                    o_op_last_stripe,
    output logic                    o_op_chain,
    output logic [      SLOT_W-1:0] o_op_src_slot,
    output logic [       LANES-1:0] o_op_valid_lanes,
    output logic [       LANES-1:0] o_op_load,
    output logic [LANES*SLOT_W-1:0] o_op_slot,
    output logic [  LANES*GF_W-1:0] o_op_coef,
    input  logic                    i_op_ready,
    input  logic                    i_xdone
);

  job_t        job;
  peel_sum_t   peel_sum;
  state_info_t state_info;
  resume_sum_t resume_sum;
  vstate_t     var_rsp;
  rec_t        rec_rsp;
  dense_info_t dq_rsp;
  lk_rsp_t     row_rsp;
  gfm_req_t    m_req;
  gfm_rsp_t    m_rsp;

  // outputs the harness reads in part
  /* verilator lint_off UNUSEDSIGNAL */
  xop_t        op;
  lk_req_t     row_req;
  sched_res_t  res;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    job                      = '0;
    job.opcode               = opcode_e'(i_opcode);
    job.kind                 = prof_kind_e'(i_kind);
    job.flags.trailers       = i_trailers;
    job.flags.restore_parity = i_restore_parity;
    job.flags.keep           = i_keep;
    job.seg_size             = i_seg_size;
    job.stride               = i_stride;
    job.block_base           = i_block_base;
    job.scratch_base         = i_scratch_base;
    job.n                    = i_n;
    job.k                    = i_k;
    job.m                    = i_n - i_k;
  end

  always_comb begin
    peel_sum               = '0;
    peel_sum.erased        = i_erased;
    peel_sum.rec_len       = i_rec_len;
    peel_sum.rec_first     = i_rec_first;
    peel_sum.inactivations = i_inactivations;
    peel_sum.rank          = i_rank;
  end

  always_comb begin
    state_info        = '0;
    state_info.kind   = state_kind_e'(i_state_kind);
    state_info.erased = i_state_erased;
  end

  always_comb begin
    resume_sum            = '0;
    resume_sum.arrivals   = i_arrivals;
    resume_sum.new_pivots = i_new_pivots;
    resume_sum.touched    = i_touched;
  end

  always_comb begin
    var_rsp           = '0;
    var_rsp.erased    = i_var_erased;
    var_rsp.resolved  = i_var_resolved;
    var_rsp.inactive  = i_var_inactive;
    var_rsp.zero_vec  = i_var_zero_vec;
    var_rsp.ordinal   = i_var_ordinal;
    var_rsp.rec_index = i_var_rec_index;
  end

  assign rec_rsp = '{var_index: i_rec_var, chk_index: i_rec_chk};

  always_comb begin
    dq_rsp            = '0;
    dq_rsp.pivot      = i_dq_pivot;
    dq_rsp.determined = i_dq_determined;
    dq_rsp.var_index  = i_dq_var;
    dq_rsp.transform  = i_dq_transform;
    dq_rsp.src_check  = i_dq_src_check;
  end

  assign row_rsp = '{index: i_row_index, last: i_row_last, empty: i_row_empty, ecc_error: 1'b0};
  assign m_rsp   = '{coef: i_m_coef, ecc_error: i_m_ecc};

  pen_sched u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (job),
      .i_start        (i_start),
      .i_phase        (phase_e'(i_phase)),
      .i_failed       (1'b0),
      .i_unknown      (1'b0),
      .o_done         (o_done),
      .o_res          (res),
      .i_abort        (i_abort),
      .i_rs_ok        (1'b1),
      .i_rs_residual  ('0),
      .i_peel_sum     (peel_sum),
      .i_state_info   (state_info),
      .i_resume_sum   (resume_sum),
      .i_pivots       (i_pivots),
      .o_rec_req_valid(o_rec_req_valid),
      .o_rec_req      (o_rec_req),
      .i_rec_req_ready(i_rec_req_ready),
      .i_rec_rsp_valid(i_rec_rsp_valid),
      .i_rec_rsp      (rec_rsp),
      .i_rec_rsp_ecc  (i_rec_ecc),
      .o_var_req_valid(o_var_req_valid),
      .o_var_req      (o_var_req),
      .i_var_req_ready(i_var_req_ready),
      .i_var_rsp_valid(i_var_rsp_valid),
      .i_var_rsp      (var_rsp),
      .i_var_rsp_ecc  (i_var_ecc),
      .o_dq_valid     (o_dq_valid),
      .o_dq_index     (o_dq_index),
      .i_dq_rsp_valid (i_dq_rsp_valid),
      .i_dq_rsp       (dq_rsp),
      .o_row_req_valid(o_row_req_valid),
      .o_row_req      (row_req),
      .i_row_req_ready(i_row_req_ready),
      .i_row_rsp_valid(i_row_rsp_valid),
      .i_row_rsp      (row_rsp),
      .o_row_rsp_ready(o_row_rsp_ready),
      .o_vr_valid     (o_vr_valid),
      .o_vr_ordinal   (o_vr_ordinal),
      .i_vr_ready     (i_vr_ready),
      .i_vr_rsp_valid (i_vr_rsp_valid),
      .i_vr_rsp       (i_vr_rsp),
      .i_vr_rsp_ecc   (i_vr_rsp_ecc),
      .o_m_req_valid  (o_m_req_valid),
      .o_m_req        (m_req),
      .i_m_rsp_valid  (i_m_rsp_valid),
      .i_m_rsp        (m_rsp),
      .o_op_valid     (o_op_valid),
      .o_op           (op),
      .i_op_ready     (i_op_ready),
      .i_xdone        (i_xdone),
      .i_xres         ('0),
      .i_check_failed (1'b0)
  );

  assign o_ecc_error      = res.ecc_error;
  assign o_row_req_index  = row_req.index;
  assign o_m_column       = m_req.column;
  assign o_m_group        = m_req.group;
  assign o_op_kind        = op.kind;
  assign o_op_addr        = op.addr;
  assign o_op_dest        = op.dest;
  assign o_op_beats       = op.beats;
  assign o_op_seg         = op.seg;
  assign o_op_stripe      = op.stripe;
  assign o_op_crc         = op.crc;
  assign o_op_last_stripe = op.last_stripe;
  assign o_op_chain       = op.chain;
  assign o_op_src_slot    = op.src_slot;
  assign o_op_valid_lanes = op.grp.valid;
  assign o_op_load        = op.grp.load;
  assign o_op_slot        = op.grp.slot;
  assign o_op_coef        = op.grp.coef;

endmodule
