// ============================================================================
// pen_state.sv : state images of type-II hybrid ARQ
// ============================================================================

module pen_state
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  job_t                          i_job,
    input  logic            [IDENT_W-1:0] i_identity,
    input  logic                          i_abort,
    input  logic                          i_clear,
    input  logic                          i_load,
    input  logic                          i_save,
    input  state_save_cmd_t               i_save_cmd,
    input  logic                          i_peel_start,
    input  logic                          i_gfinv_done,
    input  logic                          i_gfinv_ok,
    output logic                          o_done,
    output state_res_t                    o_res,
    output state_info_t                   o_info,

    // Read port 4 of pen_axi
    output logic    o_rd_req_valid,
    output rd_req_t o_rd_req,
    input  logic    i_rd_req_ready,
    input  logic    i_rd_rsp_valid,
    input  rd_rsp_t i_rd_rsp,
    output logic    o_rd_rsp_ready,

    // Write port 2 of pen_axi
    output logic     o_wr_req_valid,
    output wr_req_t  o_wr_req,
    input  logic     i_wr_req_ready,
    output logic     o_wr_beat_valid,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_beat_ready,
    input  logic     i_wr_rsp_valid,
    input  wr_rsp_t  i_wr_rsp,

    // Variable state writes of a load, to pen_peel
    output logic                o_vs_wr_valid,
    output logic    [IDX_W-1:0] o_vs_wr_index,
    output vstate_t             o_vs_wr,
    input  logic                i_vs_wr_ready,

    // Variable state reads of a save
    output logic                o_var_req_valid,
    output logic    [IDX_W-1:0] o_var_req,
    input  logic                i_var_req_ready,
    input  logic                i_var_rsp_valid,
    input  vstate_t             i_var_rsp,
    input  logic                i_var_rsp_ecc,

    // Vector writes of a load, to pen_inact
    output logic                  o_vw_valid,
    output logic     [IORD_W-1:0] o_vw_ordinal,
    output gf2_vec_t              o_vw_vec,
    input  logic                  i_vw_ready,

    // Vector reads of a save
    output logic                  o_vr_valid,
    output logic     [IORD_W-1:0] o_vr_ordinal,
    input  logic                  i_vr_ready,
    input  logic                  i_vr_rsp_valid,
    input  gf2_vec_t              i_vr_rsp,
    input  logic                  i_vr_rsp_ecc,

    // Reduce port and free columns of pen_dense
    output logic     o_red_valid,
    output gf2_vec_t o_red_vec,
    input  logic     i_red_ready,
    input  logic     i_red_rsp_valid,
    input  gf2_vec_t i_red_rsp,
    input  logic     i_red_touched,
    input  gf2_vec_t i_free
);

  // ==========================================================================
  // Image CRC, shared by the load and the save
  // ==========================================================================

  logic                    load_busy;
  logic                    load_done;
  state_res_t              load_res;
  logic                    load_crc_init;
  logic                    load_crc_step;
  logic       [DATA_W-1:0] load_crc_data;
  logic                    save_busy;
  logic                    save_done;
  state_res_t              save_res;
  logic                    save_crc_init;
  logic                    save_crc_step;
  logic       [DATA_W-1:0] save_crc_data;
  logic       [ CRC_W-1:0] crc_r;
  logic       [DATA_W-1:0] crc_data;
  logic       [DATA_W-1:0] crc_data_r;
  logic                    step_r;
  logic                    crc_ready;
  logic       [ CRC_W-1:0] data_part;
  logic       [ CRC_W-1:0] data_part_r;
  logic                    part_valid_r;
  logic       [ CRC_W-1:0] state_part;
  state_res_t              res_r;
  logic                    rs_solved_r;

  // The CRC step is linear, so the share of the beat and the share of the
  // register are formed apart. The beat is registered, its share is formed
  // from that register and registered in turn, and the register takes it
  // with its own share. The register is final two cycles after the last
  // step, which crc_ready tells the blocks.
  assign crc_data = load_busy ? load_crc_data : save_crc_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= 1'b0;
    end else begin
      step_r <= load_crc_step || save_crc_step;
    end
  end

  always_ff @(posedge i_clk) begin
    crc_data_r <= crc_data;
  end

  pen_xeng_crc128 u_crc_data (
      .i_crc ('0),
      .i_data(crc_data_r),
      .o_crc (data_part)
  );

  pen_xeng_crc128 u_crc_state (
      .i_crc (crc_r),
      .i_data('0),
      .o_crc (state_part)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
    end else begin
      part_valid_r <= step_r;
    end
  end

  assign crc_ready = !step_r && !part_valid_r;

  always_ff @(posedge i_clk) begin
    data_part_r <= data_part;
    if (load_crc_init || save_crc_init) begin
      crc_r <= '1;
    end else if (part_valid_r) begin
      crc_r <= state_part ^ data_part_r;
    end
  end

  // ==========================================================================
  // RS inversion of the last attempt
  // ==========================================================================

  // The result of pen_gfinv holds until its next start, so a job that does
  // not invert would see that of an earlier job. Every structure phase
  // therefore clears the flag, and only an inversion of the same attempt
  // that found a pivot in every erased column sets it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_solved_r <= 1'b0;
    end else if (i_peel_start) begin
      rs_solved_r <= 1'b0;
    end else if (i_gfinv_done) begin
      rs_solved_r <= i_gfinv_ok;
    end
  end

  // ==========================================================================
  // Load and save
  // ==========================================================================

  pen_state_load u_load (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job         (i_job),
      .i_identity    (i_identity),
      .i_abort       (i_abort),
      .i_start       (i_load),
      .o_busy        (load_busy),
      .o_done        (load_done),
      .o_res         (load_res),
      .o_info        (o_info),
      .o_crc_init    (load_crc_init),
      .o_crc_step    (load_crc_step),
      .o_crc_data    (load_crc_data),
      .i_crc         (crc_r),
      .i_crc_ready   (crc_ready),
      .o_rd_req_valid(o_rd_req_valid),
      .o_rd_req      (o_rd_req),
      .i_rd_req_ready(i_rd_req_ready),
      .i_rd_rsp_valid(i_rd_rsp_valid),
      .i_rd_rsp      (i_rd_rsp),
      .o_rd_rsp_ready(o_rd_rsp_ready),
      .o_vs_wr_valid (o_vs_wr_valid),
      .o_vs_wr_index (o_vs_wr_index),
      .o_vs_wr       (o_vs_wr),
      .i_vs_wr_ready (i_vs_wr_ready),
      .o_vw_valid    (o_vw_valid),
      .o_vw_ordinal  (o_vw_ordinal),
      .o_vw_vec      (o_vw_vec),
      .i_vw_ready    (i_vw_ready)
  );

  pen_state_save u_save (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (i_job),
      .i_identity     (i_identity),
      .i_start        (i_save),
      .i_clear        (i_clear),
      .i_abort        (i_abort),
      .i_save_cmd     (i_save_cmd),
      .i_rs_solved    (rs_solved_r),
      .i_info         (o_info),
      .o_busy         (save_busy),
      .o_done         (save_done),
      .o_res          (save_res),
      .o_crc_init     (save_crc_init),
      .o_crc_step     (save_crc_step),
      .o_crc_data     (save_crc_data),
      .i_crc          (crc_r),
      .i_crc_ready    (crc_ready),
      .o_wr_req_valid (o_wr_req_valid),
      .o_wr_req       (o_wr_req),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_beat_valid(o_wr_beat_valid),
      .o_wr_beat      (o_wr_beat),
      .i_wr_beat_ready(i_wr_beat_ready),
      .i_wr_rsp_valid (i_wr_rsp_valid),
      .i_wr_rsp       (i_wr_rsp),
      .o_var_req_valid(o_var_req_valid),
      .o_var_req      (o_var_req),
      .i_var_req_ready(i_var_req_ready),
      .i_var_rsp_valid(i_var_rsp_valid),
      .i_var_rsp      (i_var_rsp),
      .i_var_rsp_ecc  (i_var_rsp_ecc),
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

  // ==========================================================================
  // Result
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_r <= '0;
    end else if (load_done) begin
      res_r <= load_res;
    end else if (save_done) begin
      res_r <= save_res;
    end
  end

  // The done pulse comes one cycle after the result register is written
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= load_done || save_done;
    end
  end

  assign o_done = done_r;
  assign o_res  = res_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_one_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_busy && save_busy));

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_clear || i_load || i_save) |-> !load_busy && !save_busy && $onehot(
      {i_clear, i_load, i_save}
  ));

  a_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_done && save_done));

  a_no_step_over_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (load_crc_init || save_crc_init) |-> crc_ready);

  a_rs_result_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_peel_start || i_gfinv_done) |-> !save_busy && !(i_peel_start && i_gfinv_done));

  a_crc_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((load_crc_init || load_crc_step) && (save_crc_init || save_crc_step)));

endmodule
