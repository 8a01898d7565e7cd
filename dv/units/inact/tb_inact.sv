// ============================================================================
// tb_inact.sv : flat-port harness shell around pen_inact
// ============================================================================

module tb_inact
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,

    // commands
    input  logic               i_cmd_valid,
    input  logic [        2:0] i_cmd_op,
    input  logic [ IORD_W-1:0] i_cmd_ordinal,
    input  logic [  COL_W-1:0] i_cmd_column,
    input  logic [  IDX_W-1:0] i_cmd_tag,
    input  logic [LABEL_W-1:0] i_cmd_label,
    output logic               o_cmd_ready,

    // rows
    output logic                 o_row_valid,
    output gf2_vec_t             o_row,
    output logic     [IDX_W-1:0] o_row_check,
    input  logic                 i_row_ready,

    // tests
    output logic                 o_test_valid,
    output gf2_vec_t             o_test_vec,
    output logic     [IDX_W-1:0] o_test_tag,
    input  logic                 i_test_ready,

    // label stream
    output logic               o_lab_valid,
    output logic [  COL_W-1:0] o_lab_col,
    output logic [LABEL_W-1:0] o_lab,

    // vector port
    input  logic                  i_vw_valid,
    input  logic     [IORD_W-1:0] i_vw_ordinal,
    input  gf2_vec_t              i_vw_vec,
    output logic                  o_vw_ready,
    input  logic                  i_vr_valid,
    input  logic     [IORD_W-1:0] i_vr_ordinal,
    output logic                  o_vr_ready,
    output logic                  o_vr_rsp_valid,
    output gf2_vec_t              o_vr_rsp,
    output logic                  o_vr_rsp_ecc,

    // status
    input  logic                 i_dense_idle,
    output logic                 o_idle,
    output logic                 o_err,
    output logic [ECC_CNT_W-1:0] o_ecc_ce,
    output logic [ECC_CNT_W-1:0] o_ecc_ue
);

  inact_cmd_t cmd;

  always_comb begin
    cmd         = '0;
    cmd.op      = inact_op_e'(i_cmd_op);
    cmd.ordinal = i_cmd_ordinal;
    cmd.column  = i_cmd_column;
    cmd.tag     = i_cmd_tag;
    cmd.label   = i_cmd_label;
  end

  pen_inact u_inact (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_cmd_valid   (i_cmd_valid),
      .i_cmd         (cmd),
      .o_cmd_ready   (o_cmd_ready),
      .o_row_valid   (o_row_valid),
      .o_row         (o_row),
      .o_row_check   (o_row_check),
      .i_row_ready   (i_row_ready),
      .o_test_valid  (o_test_valid),
      .o_test_vec    (o_test_vec),
      .o_test_tag    (o_test_tag),
      .i_test_ready  (i_test_ready),
      .o_lab_valid   (o_lab_valid),
      .o_lab_col     (o_lab_col),
      .o_lab         (o_lab),
      .i_vw_valid    (i_vw_valid),
      .i_vw_ordinal  (i_vw_ordinal),
      .i_vw_vec      (i_vw_vec),
      .o_vw_ready    (o_vw_ready),
      .i_vr_valid    (i_vr_valid),
      .i_vr_ordinal  (i_vr_ordinal),
      .o_vr_ready    (o_vr_ready),
      .o_vr_rsp_valid(o_vr_rsp_valid),
      .o_vr_rsp      (o_vr_rsp),
      .o_vr_rsp_ecc  (o_vr_rsp_ecc),
      .i_dense_idle  (i_dense_idle),
      .o_idle        (o_idle),
      .o_err         (o_err),
      .o_ecc_ce      (o_ecc_ce),
      .o_ecc_ue      (o_ecc_ue)
  );

endmodule
