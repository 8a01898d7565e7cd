// ============================================================================
// tb_peel.sv : flat-port harness shell around pen_peel
// ============================================================================

module tb_peel
  import pen_pkg::*;
#(
    parameter int unsigned SEGS    = SEG_MAX,
    parameter int unsigned CHKS    = CHK_MAX,
    parameter int unsigned RECORDS = RECORD_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // job
    input  logic [       7:0] i_opcode,
    input  logic [PROF_W-1:0] i_profile,
    input  logic [ CNT_W-1:0] i_n,
    input  logic [ CNT_W-1:0] i_k,
    input  logic [ CNT_W-1:0] i_m,
    input  logic [ADDR_W-1:0] i_erasure_addr,
    input  logic [ SEQ_W-1:0] i_seq,
    input  logic              i_crc_erase,
    input  logic              i_start,
    output logic              o_done,

    // summary
    output logic [  CNT_W-1:0] o_erased,
    output logic [  CNT_W-1:0] o_resolved,
    output logic [    REC_W:0] o_rec_len,
    output logic [INACT_W-1:0] o_inactivations,
    output logic [INACT_W-1:0] o_rank,
    output logic               o_cap_erasures,
    output logic               o_cap_inact,
    output logic               o_stalled,
    output logic               o_bus_error,
    output logic               o_ecc_error,

    // bitmap read
    output logic               o_rd_req_valid,
    output logic [ ADDR_W-1:0] o_rd_addr,
    output logic [BEATS_W-1:0] o_rd_beats,
    input  logic               i_rd_req_ready,
    input  logic               i_rd_rsp_valid,
    input  logic [ DATA_W-1:0] i_rd_data,
    input  logic               i_rd_bus_error,
    input  logic               i_rd_ecc_error,
    input  logic               i_rd_last,
    output logic               o_rd_rsp_ready,

    // segments that failed their CRC
    input logic             i_crc_fail_valid,
    input logic [IDX_W-1:0] i_crc_fail_seg,

    // column lookups
    output logic              o_col_req_valid,
    output logic [PROF_W-1:0] o_col_slot,
    output logic [ IDX_W-1:0] o_col_index,
    input  logic              i_col_req_ready,
    input  logic              i_col_rsp_valid,
    input  logic [ IDX_W-1:0] i_col_index,
    input  logic              i_col_last,
    input  logic              i_col_empty,
    input  logic              i_col_ecc,
    output logic              o_col_rsp_ready,

    // data-phase reads
    input  logic             i_rec_req_valid,
    input  logic [REC_W-1:0] i_rec_req,
    output logic             o_rec_req_ready,
    output logic             o_rec_rsp_valid,
    output logic [IDX_W-1:0] o_rec_var,
    output logic [IDX_W-1:0] o_rec_chk,
    output logic             o_rec_rsp_ecc,
    input  logic             i_var_req_valid,
    input  logic [IDX_W-1:0] i_var_req,
    output logic             o_var_req_ready,
    output logic             o_var_rsp_valid,
    output logic             o_var_erased,
    output logic             o_var_resolved,
    output logic             o_var_inactive,
    output logic             o_var_zero_vec,
    output logic [ORD_W-1:0] o_var_ordinal,
    output logic [REC_W-1:0] o_var_rec_index,
    output logic             o_var_rsp_ecc,

    output logic [ECC_CNT_W-1:0] o_ecc_ce,
    output logic [ECC_CNT_W-1:0] o_ecc_ue
);

  job_t      job;
  peel_sum_t sum;
  rd_req_t   rd_req;
  rd_rsp_t   rd_rsp;
  lk_req_t   col_req;
  lk_rsp_t   col_rsp;
  rec_t      rec_rsp;
  vstate_t   var_rsp;

  // Fields the unit must not use are filled from the sequence number.
  always_comb begin
    job              = '0;
    job.seq          = i_seq;
    job.opcode       = opcode_e'(i_opcode);
    job.profile      = i_profile;
    job.block_base   = {i_seq, i_seq, 8'h00};
    job.erasure_addr = i_erasure_addr;
    job.scratch_base = {i_seq, 24'h0};
    job.kind         = KIND_BINARY;
    job.n            = i_n;
    job.k            = i_k;
    job.m            = i_m;
    job.crc_erase    = i_crc_erase;
  end

  assign rd_rsp = '{
          data: i_rd_data,
          bus_error: i_rd_bus_error,
          ecc_error: i_rd_ecc_error,
          last: i_rd_last
      };
  assign col_rsp = '{
          index: i_col_index,
          last: i_col_last,
          empty: i_col_empty,
          ecc_error: i_col_ecc
      };

  pen_peel #(
      .SEGS   (SEGS),
      .CHKS   (CHKS),
      .RECORDS(RECORDS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job           (job),
      .i_start         (i_start),
      .o_done          (o_done),
      .o_sum           (sum),
      .o_rd_req_valid  (o_rd_req_valid),
      .o_rd_req        (rd_req),
      .i_rd_req_ready  (i_rd_req_ready),
      .i_rd_rsp_valid  (i_rd_rsp_valid),
      .i_rd_rsp        (rd_rsp),
      .o_rd_rsp_ready  (o_rd_rsp_ready),
      .i_crc_fail_valid(i_crc_fail_valid),
      .i_crc_fail_seg  (i_crc_fail_seg),
      .o_col_req_valid (o_col_req_valid),
      .o_col_req       (col_req),
      .i_col_req_ready (i_col_req_ready),
      .i_col_rsp_valid (i_col_rsp_valid),
      .i_col_rsp       (col_rsp),
      .o_col_rsp_ready (o_col_rsp_ready),
      .i_rec_req_valid (i_rec_req_valid),
      .i_rec_req       (i_rec_req),
      .o_rec_req_ready (o_rec_req_ready),
      .o_rec_rsp_valid (o_rec_rsp_valid),
      .o_rec_rsp       (rec_rsp),
      .o_rec_rsp_ecc   (o_rec_rsp_ecc),
      .i_var_req_valid (i_var_req_valid),
      .i_var_req       (i_var_req),
      .o_var_req_ready (o_var_req_ready),
      .o_var_rsp_valid (o_var_rsp_valid),
      .o_var_rsp       (var_rsp),
      .o_var_rsp_ecc   (o_var_rsp_ecc),
      .o_ecc_ce        (o_ecc_ce),
      .o_ecc_ue        (o_ecc_ue)
  );

  assign o_erased        = sum.erased;
  assign o_resolved      = sum.resolved;
  assign o_rec_len       = sum.rec_len;
  assign o_inactivations = sum.inactivations;
  assign o_rank          = sum.rank;
  assign o_cap_erasures  = sum.cap_erasures;
  assign o_cap_inact     = sum.cap_inact;
  assign o_stalled       = sum.stalled;
  assign o_bus_error     = sum.bus_error;
  assign o_ecc_error     = sum.ecc_error;

  // Summary field this harness does not use
  logic unused_rec_first;
  assign unused_rec_first = ^sum.rec_first;

  assign o_rd_addr       = rd_req.addr;
  assign o_rd_beats      = rd_req.beats;
  assign o_col_slot      = col_req.slot;
  assign o_col_index     = col_req.index;
  assign o_rec_var       = rec_rsp.var_index;
  assign o_rec_chk       = rec_rsp.chk_index;
  assign o_var_erased    = var_rsp.erased;
  assign o_var_resolved  = var_rsp.resolved;
  assign o_var_inactive  = var_rsp.inactive;
  assign o_var_zero_vec  = var_rsp.zero_vec;
  assign o_var_ordinal   = var_rsp.ordinal;
  assign o_var_rec_index = var_rsp.rec_index;

endmodule
