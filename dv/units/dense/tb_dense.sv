// ============================================================================
// tb_dense.sv : flat-port harness shell around pen_dense
// ============================================================================

module tb_dense
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,

    // columns
    input logic             i_col_valid,
    input logic [COL_W-1:0] i_col,
    input logic [IDX_W-1:0] i_col_var,

    // rows
    input  logic                 i_row_valid,
    input  gf2_vec_t             i_row,
    input  logic     [IDX_W-1:0] i_row_check,
    output logic                 o_row_ready,

    // tests
    input  logic                 i_test_valid,
    input  gf2_vec_t             i_test_vec,
    input  logic     [IDX_W-1:0] i_test_tag,
    output logic                 o_test_ready,
    output logic                 o_test_valid,
    output logic     [IDX_W-1:0] o_test_tag,
    output logic                 o_test_determined,
    output logic                 o_test_touched,

    // reductions
    input  logic     i_red_valid,
    input  gf2_vec_t i_red_vec,
    output logic     o_red_ready,
    output logic     o_red_valid,
    output gf2_vec_t o_red_vec,
    output logic     o_red_touched,

    // status
    output logic     [INACT_W-1:0] o_rank,
    output gf2_vec_t               o_pivots,
    output gf2_vec_t               o_free,
    output logic                   o_idle,

    // label stream
    input logic               i_lab_valid,
    input logic [  COL_W-1:0] i_lab_col,
    input logic [LABEL_W-1:0] i_lab,

    // query
    input  logic                   i_dq_valid,
    input  logic     [  COL_W-1:0] i_dq_index,
    output logic                   o_dq_rsp_valid,
    output logic                   o_dq_pivot,
    output logic                   o_dq_determined,
    output logic     [  IDX_W-1:0] o_dq_var,
    output gf2_vec_t               o_dq_transform,
    output logic     [  IDX_W-1:0] o_dq_src_check,
    output logic     [LABEL_W-1:0] o_dq_src_label
);

  dense_test_t test;
  dense_info_t info;

  pen_dense u_dense (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_col_valid   (i_col_valid),
      .i_col         (i_col),
      .i_col_var     (i_col_var),
      .i_row_valid   (i_row_valid),
      .i_row         (i_row),
      .i_row_check   (i_row_check),
      .o_row_ready   (o_row_ready),
      .i_test_valid  (i_test_valid),
      .i_test_vec    (i_test_vec),
      .i_test_tag    (i_test_tag),
      .o_test_ready  (o_test_ready),
      .o_test_valid  (o_test_valid),
      .o_test        (test),
      .i_red_valid   (i_red_valid),
      .i_red_vec     (i_red_vec),
      .o_red_ready   (o_red_ready),
      .o_red_valid   (o_red_valid),
      .o_red_vec     (o_red_vec),
      .o_red_touched (o_red_touched),
      .o_rank        (o_rank),
      .o_pivots      (o_pivots),
      .o_free        (o_free),
      .o_idle        (o_idle),
      .i_lab_valid   (i_lab_valid),
      .i_lab_col     (i_lab_col),
      .i_lab         (i_lab),
      .i_dq_valid    (i_dq_valid),
      .i_dq_index    (i_dq_index),
      .o_dq_rsp_valid(o_dq_rsp_valid),
      .o_dq_rsp      (info)
  );

  assign o_test_tag        = test.tag;
  assign o_test_determined = test.determined;
  assign o_test_touched    = test.touched;
  assign o_dq_pivot        = info.pivot;
  assign o_dq_determined   = info.determined;
  assign o_dq_var          = info.var_index;
  assign o_dq_transform    = info.transform;
  assign o_dq_src_check    = info.src_check;
  assign o_dq_src_label    = info.src_label;

endmodule
