// ============================================================================
// tb_state.sv : flat-port harness shell around pen_state
// ============================================================================

module tb_state
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job
    input logic [         7:0] i_opcode,
    input logic [  PROF_W-1:0] i_profile,
    input logic                i_trailers,
    input logic                i_restore_parity,
    input logic [  SIZE_W-1:0] i_seg_size,
    input logic [STRIDE_W-1:0] i_stride,
    input logic [  ADDR_W-1:0] i_block_base,
    input logic [  ADDR_W-1:0] i_scratch_base,
    input logic [  ADDR_W-1:0] i_state_in,
    input logic [  ADDR_W-1:0] i_state_out,
    input logic [         7:0] i_kind,
    input logic [   CNT_W-1:0] i_n,
    input logic [   CNT_W-1:0] i_k,
    input logic [   CNT_W-1:0] i_m,
    input logic [ IDENT_W-1:0] i_identity,

    // operations
    input  logic               i_abort,
    input  logic               i_clear,
    input  logic               i_load,
    input  logic               i_save,
    input  logic [        7:0] i_save_kind,
    input  logic [        7:0] i_save_source,
    input  logic [  CNT_W-1:0] i_save_erased,
    input  logic [INACT_W-1:0] i_save_inact,
    input  logic               i_peel_start,
    input  logic               i_gfinv_done,
    input  logic               i_gfinv_ok,
    output logic               o_done,
    output logic               o_bad,
    output logic               o_bus_error,
    output logic               o_ecc_error,

    // image fields
    output logic     [        7:0] o_info_kind,
    output logic     [  GEN_W-1:0] o_info_generation,
    output logic     [  CNT_W-1:0] o_info_erased,
    output logic     [  CNT_W-1:0] o_info_open,
    output logic     [INACT_W-1:0] o_info_inact,
    output logic     [INACT_W-1:0] o_info_free_count,
    output gf2_vec_t               o_info_free,

    // read port
    output logic               o_rd_req_valid,
    output logic [ ADDR_W-1:0] o_rd_req_addr,
    output logic [BEATS_W-1:0] o_rd_req_beats,
    input  logic               i_rd_req_ready,
    input  logic               i_rd_rsp_valid,
    input  logic [ DATA_W-1:0] i_rd_rsp_data,
    input  logic               i_rd_rsp_bus_error,
    input  logic               i_rd_rsp_ecc_error,
    input  logic               i_rd_rsp_last,
    output logic               o_rd_rsp_ready,

    // write port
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

    // variable state of pen_peel
    output logic             o_vs_wr_valid,
    output logic [IDX_W-1:0] o_vs_wr_index,
    output logic [     31:0] o_vs_wr,
    input  logic             i_vs_wr_ready,
    output logic             o_var_req_valid,
    output logic [IDX_W-1:0] o_var_req,
    input  logic             i_var_req_ready,
    input  logic             i_var_rsp_valid,
    input  logic [     31:0] i_var_rsp,
    input  logic             i_var_rsp_ecc,

    // vectors of pen_inact
    output logic                  o_vw_valid,
    output logic     [IORD_W-1:0] o_vw_ordinal,
    output gf2_vec_t              o_vw_vec,
    input  logic                  i_vw_ready,
    output logic                  o_vr_valid,
    output logic     [IORD_W-1:0] o_vr_ordinal,
    input  logic                  i_vr_ready,
    input  logic                  i_vr_rsp_valid,
    input  gf2_vec_t              i_vr_rsp,
    input  logic                  i_vr_rsp_ecc,

    // reduction of pen_dense
    output logic     o_red_valid,
    output gf2_vec_t o_red_vec,
    input  logic     i_red_ready,
    input  logic     i_red_rsp_valid,
    input  gf2_vec_t i_red_rsp,
    input  logic     i_red_touched,
    input  gf2_vec_t i_free
);

  job_t            job;
  state_save_cmd_t save_cmd;
  state_res_t      res;
  state_info_t     info;
  rd_req_t         rd_req;
  rd_rsp_t         rd_rsp;
  wr_req_t         wr_req;
  wr_beat_t        wr_beat;
  wr_rsp_t         wr_rsp;
  vstate_t         vs_wr;

  always_comb begin
    job                      = '0;
    job.opcode               = opcode_e'(i_opcode);
    job.profile              = i_profile;
    job.flags.trailers       = i_trailers;
    job.flags.restore_parity = i_restore_parity;
    job.seg_size             = i_seg_size;
    job.stride               = i_stride;
    job.block_base           = i_block_base;
    job.scratch_base         = i_scratch_base;
    job.state_in             = i_state_in;
    job.state_out            = i_state_out;
    job.kind                 = prof_kind_e'(i_kind);
    job.n                    = i_n;
    job.k                    = i_k;
    job.m                    = i_m;
    save_cmd.kind            = state_kind_e'(i_save_kind);
    save_cmd.source          = state_kind_e'(i_save_source);
    save_cmd.erased          = i_save_erased;
    save_cmd.inactivations   = i_save_inact;
    rd_rsp.data              = i_rd_rsp_data;
    rd_rsp.bus_error         = i_rd_rsp_bus_error;
    rd_rsp.ecc_error         = i_rd_rsp_ecc_error;
    rd_rsp.last              = i_rd_rsp_last;
    wr_rsp.bus_error         = i_wr_rsp_bus_error;
  end

  assign o_bad             = res.bad;
  assign o_bus_error       = res.bus_error;
  assign o_ecc_error       = res.ecc_error;
  assign o_info_kind       = info.kind;
  assign o_info_generation = info.generation;
  assign o_info_erased     = info.erased;
  assign o_info_open       = info.open_count;
  assign o_info_inact      = info.inactivations;
  assign o_info_free_count = info.free_count;
  assign o_info_free       = info.free;
  assign o_rd_req_addr     = rd_req.addr;
  assign o_rd_req_beats    = rd_req.beats;
  assign o_wr_req_addr     = wr_req.addr;
  assign o_wr_req_beats    = wr_req.beats;
  assign o_wr_beat_data    = wr_beat.data;
  assign o_wr_beat_strb    = wr_beat.strb;
  assign o_wr_beat_last    = wr_beat.last;
  assign o_vs_wr           = vs_wr;

  pen_state u_state (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (job),
      .i_identity     (i_identity),
      .i_abort        (i_abort),
      .i_clear        (i_clear),
      .i_load         (i_load),
      .i_save         (i_save),
      .i_save_cmd     (save_cmd),
      .i_peel_start   (i_peel_start),
      .i_gfinv_done   (i_gfinv_done),
      .i_gfinv_ok     (i_gfinv_ok),
      .o_done         (o_done),
      .o_res          (res),
      .o_info         (info),
      .o_rd_req_valid (o_rd_req_valid),
      .o_rd_req       (rd_req),
      .i_rd_req_ready (i_rd_req_ready),
      .i_rd_rsp_valid (i_rd_rsp_valid),
      .i_rd_rsp       (rd_rsp),
      .o_rd_rsp_ready (o_rd_rsp_ready),
      .o_wr_req_valid (o_wr_req_valid),
      .o_wr_req       (wr_req),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_beat_valid(o_wr_beat_valid),
      .o_wr_beat      (wr_beat),
      .i_wr_beat_ready(i_wr_beat_ready),
      .i_wr_rsp_valid (i_wr_rsp_valid),
      .i_wr_rsp       (wr_rsp),
      .o_vs_wr_valid  (o_vs_wr_valid),
      .o_vs_wr_index  (o_vs_wr_index),
      .o_vs_wr        (vs_wr),
      .i_vs_wr_ready  (i_vs_wr_ready),
      .o_var_req_valid(o_var_req_valid),
      .o_var_req      (o_var_req),
      .i_var_req_ready(i_var_req_ready),
      .i_var_rsp_valid(i_var_rsp_valid),
      .i_var_rsp      (vstate_t'(i_var_rsp)),
      .i_var_rsp_ecc  (i_var_rsp_ecc),
      .o_vw_valid     (o_vw_valid),
      .o_vw_ordinal   (o_vw_ordinal),
      .o_vw_vec       (o_vw_vec),
      .i_vw_ready     (i_vw_ready),
      .o_vr_valid     (o_vr_valid),
      .o_vr_ordinal   (o_vr_ordinal),
      .i_vr_ready     (i_vr_ready),
      .i_vr_rsp_valid (i_vr_rsp_valid),
      .i_vr_rsp       (i_vr_rsp),
      .i_vr_rsp_ecc   (i_vr_rsp_ecc),
      .o_red_valid    (o_red_valid),
      .o_red_vec      (o_red_vec),
      .i_red_ready    (i_red_ready),
      .i_red_rsp_valid(i_red_rsp_valid),
      .i_red_rsp      (i_red_rsp),
      .i_red_touched  (i_red_touched),
      .i_free         (i_free)
  );

  // Every valid output is low while reset is asserted
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_rd_req_valid || o_rd_rsp_ready || o_wr_req_valid || o_wr_beat_valid
                   || o_vs_wr_valid || o_var_req_valid || o_vw_valid || o_vr_valid
                   || o_red_valid));

endmodule
