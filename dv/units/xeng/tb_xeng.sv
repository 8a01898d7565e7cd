// ============================================================================
// tb_xeng.sv : flat-port wrapper of pen_xeng for the C++ testbench
// ============================================================================

module tb_xeng
  import pen_pkg::*;
#(
    parameter int unsigned SEGS = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_trailers,
    input logic i_rs,
    input logic i_abort,

    input  logic                     i_op_valid,
    input  logic [              2:0] i_op_kind,
    input  logic [       ADDR_W-1:0] i_op_addr,
    input  logic [       ADDR_W-1:0] i_op_dest,
    input  logic [      BEATS_W-1:0] i_op_beats,
    input  logic [        IDX_W-1:0] i_op_seg,
    input  logic [     STRIPE_W-1:0] i_op_stripe,
    input  logic                     i_op_crc,
    input  logic                     i_op_last_stripe,
    input  logic                     i_op_chain,
    input  logic [       SLOT_W-1:0] i_op_src_slot,
    input  logic [        LANES-1:0] i_op_grp_valid,
    input  logic [        LANES-1:0] i_op_grp_load,
    input  logic [ LANES*SLOT_W-1:0] i_op_grp_slot,
    input  logic [   LANES*GF_W-1:0] i_op_grp_coef,
    input  logic [       DATA_W-1:0] i_op_imm,
    output logic                     o_op_ready,
    output logic                     o_done,
    output logic                     o_res_crc_error,
    output logic [        CNT_W-1:0] o_res_crc_failures,
    output logic                     o_res_bus_error,
    output logic                     o_res_ecc_error,
    output logic                     o_res_check_error,
    output logic                     o_crc_fail_valid,
    output logic [        IDX_W-1:0] o_crc_fail_seg,
    output logic                     o_check_failed,
    output logic                     o_chk_fail_valid,
    output logic [        IDX_W-1:0] o_chk_fail_check,
    output logic [RS_R_MAX*GF_W-1:0] o_syn,

    output logic               o_rd_req_valid,
    output logic [ ADDR_W-1:0] o_rd_req_addr,
    output logic [BEATS_W-1:0] o_rd_req_beats,
    input  logic               i_rd_req_ready,
    input  logic               i_rd_rsp_valid,
    input  logic [ DATA_W-1:0] i_rd_rsp_data,
    input  logic               i_rd_rsp_bus_error,
    input  logic               i_rd_rsp_last,
    output logic               o_rd_rsp_ready,

    output logic                o_wr_req_valid,
    output logic [  ADDR_W-1:0] o_wr_req_addr,
    output logic [WBEATS_W-1:0] o_wr_req_beats,
    input  logic                i_wr_req_ready,
    output logic                o_wr_beat_valid,
    output logic [  DATA_W-1:0] o_wr_beat_data,
    output logic [  STRB_W-1:0] o_wr_beat_strb,
    output logic                o_wr_beat_last,
    input  logic                i_wr_beat_ready,
    input  logic                i_wr_rsp_valid,
    input  logic                i_wr_rsp_bus_error,

    output logic [ECC_CNT_W-1:0] o_ecc_ce,
    output logic [ECC_CNT_W-1:0] o_ecc_ue
);

  job_t     job;
  xop_t     op;
  xres_t    res;
  gf_syn_t  syn;
  rd_req_t  rd_req;
  rd_rsp_t  rd_rsp;
  wr_req_t  wr_req;
  wr_beat_t wr_beat;
  wr_rsp_t  wr_rsp;

  always_comb begin
    job = '0;
    job.flags.trailers = i_trailers;
    job.kind = i_rs ? KIND_RS : KIND_BINARY;
    op = '0;
    op.kind = xop_kind_e'(i_op_kind);
    op.addr = i_op_addr;
    op.dest = i_op_dest;
    op.beats = i_op_beats;
    op.seg = i_op_seg;
    op.stripe = i_op_stripe;
    op.crc = i_op_crc;
    op.last_stripe = i_op_last_stripe;
    op.chain = i_op_chain;
    op.src_slot = i_op_src_slot;
    op.grp.valid = i_op_grp_valid;
    op.grp.load = i_op_grp_load;
    op.grp.slot = i_op_grp_slot;
    op.grp.coef = i_op_grp_coef;
    op.imm = i_op_imm;
    rd_rsp = '{
        data: i_rd_rsp_data,
        bus_error: i_rd_rsp_bus_error,
        ecc_error: 1'b0,
        last: i_rd_rsp_last
    };
    wr_rsp = '{bus_error: i_wr_rsp_bus_error};
  end

  pen_xeng #(
      .SEGS(SEGS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job           (job),
      .i_abort         (i_abort),
      .i_op_valid      (i_op_valid),
      .i_op            (op),
      .o_op_ready      (o_op_ready),
      .o_done          (o_done),
      .o_res           (res),
      .o_crc_fail_valid(o_crc_fail_valid),
      .o_crc_fail_seg  (o_crc_fail_seg),
      .o_check_failed  (o_check_failed),
      .o_chk_fail_valid(o_chk_fail_valid),
      .o_chk_fail_check(o_chk_fail_check),
      .o_syn           (syn),
      .o_rd_req_valid  (o_rd_req_valid),
      .o_rd_req        (rd_req),
      .i_rd_req_ready  (i_rd_req_ready),
      .i_rd_rsp_valid  (i_rd_rsp_valid),
      .i_rd_rsp        (rd_rsp),
      .o_rd_rsp_ready  (o_rd_rsp_ready),
      .o_wr_req_valid  (o_wr_req_valid),
      .o_wr_req        (wr_req),
      .i_wr_req_ready  (i_wr_req_ready),
      .o_wr_beat_valid (o_wr_beat_valid),
      .o_wr_beat       (wr_beat),
      .i_wr_beat_ready (i_wr_beat_ready),
      .i_wr_rsp_valid  (i_wr_rsp_valid),
      .i_wr_rsp        (wr_rsp),
      .o_ecc_ce        (o_ecc_ce),
      .o_ecc_ue        (o_ecc_ue)
  );

  assign o_res_crc_error    = res.crc_error;
  assign o_res_crc_failures = res.crc_failures;
  assign o_res_bus_error    = res.bus_error;
  assign o_res_ecc_error    = res.ecc_error;
  assign o_res_check_error  = res.check_error;
  assign o_syn              = syn;
  assign o_rd_req_addr      = rd_req.addr;
  assign o_rd_req_beats     = rd_req.beats;
  assign o_wr_req_addr      = wr_req.addr;
  assign o_wr_req_beats     = wr_req.beats;
  assign o_wr_beat_data     = wr_beat.data;
  assign o_wr_beat_strb     = wr_beat.strb;
  assign o_wr_beat_last     = wr_beat.last;

endmodule
