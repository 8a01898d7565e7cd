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
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_cmd_valid (i_cmd_valid),
      .i_cmd       (cmd),
      .o_cmd_ready (o_cmd_ready),
      .o_row_valid (o_row_valid),
      .o_row       (o_row),
      .o_row_check (o_row_check),
      .i_row_ready (i_row_ready),
      .o_test_valid(o_test_valid),
      .o_test_vec  (o_test_vec),
      .o_test_tag  (o_test_tag),
      .i_test_ready(i_test_ready),
      .o_lab_valid (o_lab_valid),
      .o_lab_col   (o_lab_col),
      .o_lab       (o_lab),
      .i_dense_idle(i_dense_idle),
      .o_idle      (o_idle),
      .o_err       (o_err),
      .o_ecc_ce    (o_ecc_ce),
      .o_ecc_ue    (o_ecc_ue)
  );

endmodule
