// ============================================================================
// tb_sched.sv : flat-port harness shell around pen_sched
// ============================================================================

module tb_sched
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job
    input  logic [   CNT_W-1:0] i_n,
    input  logic [   CNT_W-1:0] i_k,
    input  logic [  SIZE_W-1:0] i_seg_size,
    input  logic [STRIDE_W-1:0] i_stride,
    input  logic [  ADDR_W-1:0] i_block_base,
    input  logic                i_restore_parity,
    input  logic                i_start,
    output logic                o_done,
    output logic                o_ecc_error,

    // variable state reads
    output logic             o_var_req_valid,
    output logic [IDX_W-1:0] o_var_req,
    input  logic             i_var_req_ready,
    input  logic             i_var_rsp_valid,
    input  logic             i_var_erased,
    input  logic [ORD_W-1:0] i_var_ordinal,

    // recovery matrix reads
    output logic                  o_m_req_valid,
    output logic [  RS_COL_W-1:0] o_m_column,
    output logic [  RS_GRP_W-1:0] o_m_group,
    input  logic                  i_m_rsp_valid,
    input  logic [LANES*GF_W-1:0] i_m_coef,

    // symbol operations
    output logic                    o_op_valid,
    output logic [             2:0] o_op_kind,
    output logic [      ADDR_W-1:0] o_op_addr,
    output logic [     BEATS_W-1:0] o_op_beats,
    output logic [       IDX_W-1:0] o_op_seg,
    output logic [    STRIPE_W-1:0] o_op_stripe,
    output logic                    o_op_chain,
    output logic [      SLOT_W-1:0] o_op_src_slot,
    output logic [       LANES-1:0] o_op_valid_lanes,
    output logic [       LANES-1:0] o_op_load,
    output logic [LANES*SLOT_W-1:0] o_op_slot,
    output logic [  LANES*GF_W-1:0] o_op_coef,
    input  logic                    i_op_ready,
    input  logic                    i_xdone,

    // read ports of binary jobs, never used here
    output logic o_rec_req_valid,
    output logic o_dq_valid,
    output logic o_row_req_valid
);

  job_t                   job;
  peel_sum_t              peel_sum;
  vstate_t                var_rsp;
  gfm_req_t               m_req;
  gfm_rsp_t               m_rsp;

  // outputs the harness does not read
  /* verilator lint_off UNUSEDSIGNAL */
  xop_t                   op;
  sched_res_t             res;
  lk_req_t                row_req;
  logic                   row_rsp_ready;
  logic       [REC_W-1:0] rec_req;
  logic       [COL_W-1:0] dq_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // RS DECODE job without TRAILERS or CHECK
  always_comb begin
    job                      = '0;
    job.opcode               = OPC_DECODE;
    job.kind                 = KIND_RS;
    job.flags.restore_parity = i_restore_parity;
    job.seg_size             = i_seg_size;
    job.stride               = i_stride;
    job.block_base           = i_block_base;
    job.n                    = i_n;
    job.k                    = i_k;
    job.m                    = i_n - i_k;
  end

  assign peel_sum = '0;

  always_comb begin
    var_rsp         = '0;
    var_rsp.erased  = i_var_erased;
    var_rsp.ordinal = i_var_ordinal;
  end

  assign m_rsp = '{coef: i_m_coef, ecc_error: 1'b0};

  pen_sched u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (job),
      .i_start        (i_start),
      .i_phase        (PH_DATA),
      .i_failed       (1'b0),
      .i_unknown      (1'b0),
      .o_done         (o_done),
      .o_res          (res),
      .i_abort        (1'b0),
      .i_rs_ok        (1'b1),
      .i_rs_residual  ('0),
      .i_peel_sum     (peel_sum),
      .o_rec_req_valid(o_rec_req_valid),
      .o_rec_req      (rec_req),
      .i_rec_req_ready(1'b1),
      .i_rec_rsp_valid(1'b0),
      .i_rec_rsp      ('0),
      .i_rec_rsp_ecc  (1'b0),
      .o_var_req_valid(o_var_req_valid),
      .o_var_req      (o_var_req),
      .i_var_req_ready(i_var_req_ready),
      .i_var_rsp_valid(i_var_rsp_valid),
      .i_var_rsp      (var_rsp),
      .i_var_rsp_ecc  (1'b0),
      .o_dq_valid     (o_dq_valid),
      .o_dq_index     (dq_index),
      .i_dq_rsp_valid (1'b0),
      .i_dq_rsp       ('0),
      .o_row_req_valid(o_row_req_valid),
      .o_row_req      (row_req),
      .i_row_req_ready(1'b1),
      .i_row_rsp_valid(1'b0),
      .i_row_rsp      ('0),
      .o_row_rsp_ready(row_rsp_ready),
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
  assign o_m_column       = m_req.column;
  assign o_m_group        = m_req.group;
  assign o_op_kind        = op.kind;
  assign o_op_addr        = op.addr;
  assign o_op_beats       = op.beats;
  assign o_op_seg         = op.seg;
  assign o_op_stripe      = op.stripe;
  assign o_op_chain       = op.chain;
  assign o_op_src_slot    = op.src_slot;
  assign o_op_valid_lanes = op.grp.valid;
  assign o_op_load        = op.grp.load;
  assign o_op_slot        = op.grp.slot;
  assign o_op_coef        = op.grp.coef;

endmodule
