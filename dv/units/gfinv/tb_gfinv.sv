// ============================================================================
// tb_gfinv.sv : flat-port harness shell around pen_gfinv
// ============================================================================

module tb_gfinv
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job
    input  logic [   CNT_W-1:0] i_n,
    input  logic [   CNT_W-1:0] i_k,
    input  logic [  PROF_W-1:0] i_profile,
    input  logic [   SEQ_W-1:0] i_seq,
    input  logic                i_check,
    input  logic                i_abort,
    input  logic                i_start,
    output logic                o_done,
    output logic                o_ok,
    output logic [RS_RES_W-1:0] o_residual,
    output logic                o_ecc_error,

    // location
    input  logic                     i_locate,
    input  logic [RS_R_MAX*GF_W-1:0] i_syn,
    output logic [              1:0] o_loc_match,
    output logic [        IDX_W-1:0] o_loc_seg,
    output logic                     o_loc_ecc,
    output logic                     o_mark_valid,
    output logic [        IDX_W-1:0] o_mark_seg,

    // variable state reads
    output logic             o_var_req_valid,
    output logic [IDX_W-1:0] o_var_req,
    input  logic             i_var_req_ready,
    input  logic             i_var_rsp_valid,
    input  logic             i_var_erased,
    input  logic [ORD_W-1:0] i_var_ordinal,
    input  logic             i_var_rsp_ecc,

    // table reads
    output logic              o_tab_req_valid,
    output logic [PROF_W-1:0] o_tab_slot,
    output logic [EDGE_W-1:0] o_tab_offset,
    input  logic              i_tab_req_ready,
    input  logic              i_tab_rsp_valid,
    input  logic [      15:0] i_tab_data,
    input  logic              i_tab_ecc,

    // recovery matrix reads
    input  logic                  i_m_req_valid,
    input  logic [  RS_COL_W-1:0] i_m_column,
    input  logic [  RS_GRP_W-1:0] i_m_group,
    output logic                  o_m_rsp_valid,
    output logic [LANES*GF_W-1:0] o_m_coef,
    output logic                  o_m_ecc,

    output logic [ECC_CNT_W-1:0] o_ecc_ce,
    output logic [ECC_CNT_W-1:0] o_ecc_ue
);

  job_t       job;
  gfinv_res_t res;
  vstate_t    var_rsp;
  tab_req_t   tab_req;
  tab_rsp_t   tab_rsp;
  gfm_req_t   m_req;
  gfm_rsp_t   m_rsp;
  loc_res_t   loc;

  // Fields the unit must not use are filled from the sequence number
  always_comb begin
    job              = '0;
    job.seq          = i_seq;
    job.opcode       = OPC_DECODE;
    job.profile      = i_profile;
    job.block_base   = {i_seq, i_seq, 8'h00};
    job.erasure_addr = {i_seq, 24'h0};
    job.scratch_base = {8'h00, i_seq, i_seq};
    job.kind         = KIND_RS;
    job.flags.check  = i_check;
    job.n            = i_n;
    job.k            = i_k;
    job.m            = i_n - i_k;
  end

  always_comb begin
    var_rsp          = '0;
    var_rsp.erased   = i_var_erased;
    var_rsp.ordinal  = i_var_ordinal;
    var_rsp.resolved = i_seq[0];
  end

  assign tab_rsp = '{data: i_tab_data, ecc_error: i_tab_ecc};
  assign m_req   = '{column: i_m_column, group: i_m_group};

  pen_gfinv u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (job),
      .i_abort        (i_abort),
      .i_start        (i_start),
      .o_done         (o_done),
      .o_res          (res),
      .i_locate       (i_locate),
      .o_loc          (loc),
      .i_syn          (i_syn),
      .o_mark_valid   (o_mark_valid),
      .o_mark_seg     (o_mark_seg),
      .o_var_req_valid(o_var_req_valid),
      .o_var_req      (o_var_req),
      .i_var_req_ready(i_var_req_ready),
      .i_var_rsp_valid(i_var_rsp_valid),
      .i_var_rsp      (var_rsp),
      .i_var_rsp_ecc  (i_var_rsp_ecc),
      .o_tab_req_valid(o_tab_req_valid),
      .o_tab_req      (tab_req),
      .i_tab_req_ready(i_tab_req_ready),
      .i_tab_rsp_valid(i_tab_rsp_valid),
      .i_tab_rsp      (tab_rsp),
      .i_m_req_valid  (i_m_req_valid),
      .i_m_req        (m_req),
      .o_m_rsp_valid  (o_m_rsp_valid),
      .o_m_rsp        (m_rsp),
      .o_ecc_ce       (o_ecc_ce),
      .o_ecc_ue       (o_ecc_ue)
  );

  assign o_ok         = res.ok;
  assign o_residual   = res.residual;
  assign o_loc_match  = loc.match;
  assign o_loc_seg    = loc.seg;
  assign o_loc_ecc    = loc.ecc_error;
  assign o_ecc_error  = res.ecc_error;
  assign o_tab_slot   = tab_req.slot;
  assign o_tab_offset = tab_req.offset;
  assign o_m_coef     = m_rsp.coef;
  assign o_m_ecc      = m_rsp.ecc_error;

endmodule
