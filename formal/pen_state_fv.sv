// ============================================================================
// pen_state_fv.sv : proof harness of the state image unit
// ============================================================================

module pen_state_fv
  import pen_pkg::*;
#(
    parameter int unsigned MAX_N            = 4,
    parameter bit          CLEAR_AFTER_STOP = 1'b1
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input job_t                          i_job,
    input logic            [IDENT_W-1:0] i_identity,
    input logic                          i_abort,
    input logic                          i_clear,
    input logic                          i_load,
    input logic                          i_save,
    input state_save_cmd_t               i_save_cmd,
    input logic                          i_peel_start,
    input logic                          i_gfinv_done,
    input logic                          i_gfinv_ok,
    input logic                          i_rd_req_ready,
    input logic                          i_rd_rsp_valid,
    input rd_rsp_t                       i_rd_rsp,
    input logic                          i_wr_req_ready,
    input logic                          i_wr_beat_ready,
    input logic                          i_wr_rsp_valid,
    input wr_rsp_t                       i_wr_rsp,
    input logic                          i_vs_wr_ready,
    input logic                          i_var_req_ready,
    input logic                          i_var_rsp_valid,
    input vstate_t                       i_var_rsp,
    input logic                          i_var_rsp_ecc,
    input logic                          i_vw_ready,
    input logic                          i_vr_ready,
    input logic                          i_vr_rsp_valid,
    input gf2_vec_t                      i_vr_rsp,
    input logic                          i_vr_rsp_ecc,
    input logic                          i_red_ready,
    input logic                          i_red_rsp_valid,
    input gf2_vec_t                      i_red_rsp,
    input logic                          i_red_touched,
    input gf2_vec_t                      i_free
);

  // verilog_format: off
  localparam int unsigned AREA_W = ADDR_W + 2;
  // verilog_format: on

  // The initial value marks the first cycle of the proof, which starts in reset

  /* verilator lint_off PROCASSINIT */
  logic first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ==========================================================================
  // Unit, with its checker bound in
  // ==========================================================================

  logic        done;
  state_res_t  res;
  logic        rd_req_valid;
  logic        wr_req_valid;
  logic        wr_beat_valid;
  logic        vs_wr_valid;
  logic        vw_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  pen_state u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (i_job),
      .i_identity     (i_identity),
      .i_abort        (i_abort),
      .i_clear        (i_clear),
      .i_load         (i_load),
      .i_save         (i_save),
      .i_save_cmd     (i_save_cmd),
      .i_peel_start   (i_peel_start),
      .i_gfinv_done   (i_gfinv_done),
      .i_gfinv_ok     (i_gfinv_ok),
      .o_done         (done),
      .o_res          (res),
      .o_info         (),
      .o_rd_req_valid (rd_req_valid),
      .o_rd_req       (),
      .i_rd_req_ready (i_rd_req_ready),
      .i_rd_rsp_valid (i_rd_rsp_valid),
      .i_rd_rsp       (i_rd_rsp),
      .o_rd_rsp_ready (),
      .o_wr_req_valid (wr_req_valid),
      .o_wr_req       (),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_beat_valid(wr_beat_valid),
      .o_wr_beat      (),
      .i_wr_beat_ready(i_wr_beat_ready),
      .i_wr_rsp_valid (i_wr_rsp_valid),
      .i_wr_rsp       (i_wr_rsp),
      .o_vs_wr_valid  (vs_wr_valid),
      .o_vs_wr_index  (),
      .o_vs_wr        (),
      .i_vs_wr_ready  (i_vs_wr_ready),
      .o_var_req_valid(),
      .o_var_req      (),
      .i_var_req_ready(i_var_req_ready),
      .i_var_rsp_valid(i_var_rsp_valid),
      .i_var_rsp      (i_var_rsp),
      .i_var_rsp_ecc  (i_var_rsp_ecc),
      .o_vw_valid     (vw_valid),
      .o_vw_ordinal   (),
      .o_vw_vec       (),
      .i_vw_ready     (i_vw_ready),
      .o_vr_valid     (),
      .o_vr_ordinal   (),
      .i_vr_ready     (i_vr_ready),
      .i_vr_rsp_valid (i_vr_rsp_valid),
      .i_vr_rsp       (i_vr_rsp),
      .i_vr_rsp_ecc   (i_vr_rsp_ecc),
      .o_red_valid    (),
      .o_red_vec      (),
      .i_red_ready    (i_red_ready),
      .i_red_rsp_valid(i_red_rsp_valid),
      .i_red_rsp      (i_red_rsp),
      .i_red_touched  (i_red_touched),
      .i_free         (i_free)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Environment: the checker's neighbour rules and small images
  // ==========================================================================

  logic start;
  logic idle;
  logic stopped_save_r;

  // A save stopped by an error leaves a full bitmap beat behind, which the
  // next clear writes (known issues). The task that excludes the case holds
  // every save and load after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_save_r <= 1'b0;
    end else if (i_save) begin
      stopped_save_r <= 1'b0;
    end else if (done && (u_dut.u_state_sva.op_r == 2'd3) && (res.bus_error || res.ecc_error)) begin
      stopped_save_r <= 1'b1;
    end
  end

  assign start = i_clear || i_load || i_save;
  assign idle  = (u_dut.u_state_sva.op_r == 2'd0) || done;

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      // one operation at a time, on a job held until its done
      if (start) begin
        assume (idle && (2'(i_clear) + 2'(i_load) + 2'(i_save) == 2'd1));
      end
      if (!start && (u_dut.u_state_sva.op_r != 2'd0)) begin
        assume ((i_job == u_dut.u_state_sva.job_r)
                && (i_identity == u_dut.u_state_sva.identity_r));
      end
      if (i_clear) begin
        assume (i_job.opcode != OPC_RESUME);
        assume (CLEAR_AFTER_STOP || !(stopped_save_r || (done && (u_dut.u_state_sva.op_r == 2'd3)
                                                          && (res.bus_error || res.ecc_error))));
      end
      if (u_dut.u_state_sva.op_r == 2'd3) begin
        assume (!i_abort && !i_peel_start && !i_gfinv_done);
      end

      // responses only for requests outstanding
      if (i_rd_rsp_valid) begin
        assume (u_dut.u_state_sva.rd_beats_out_r != '0);
      end
      if (i_wr_rsp_valid) begin
        assume (u_dut.u_state_sva.wr_cmd_full_r != '0);
      end
      if (i_var_rsp_valid) begin
        assume (u_dut.u_state_sva.var_out_r != '0);
      end
      if (i_vr_rsp_valid) begin
        assume (u_dut.u_state_sva.vr_out_r != '0);
      end
      if (i_red_rsp_valid) begin
        assume (u_dut.u_state_sva.red_out_r != '0);
      end

      // small blocks at aligned addresses, state-out and the generation
      // word apart from state-in
      assume ((i_job.n != '0) && (i_job.n <= CNT_W'(MAX_N)) && (i_job.k <= i_job.n));
      assume ((i_job.state_in[3:0] == '0) && (i_job.state_out[3:0] == '0)
              && (i_job.scratch_base[3:0] == '0));
      assume ((AREA_W'(i_job.state_in) + AREA_W'(STATE_AREA_BYTES)) <= (AREA_W'(1) << ADDR_W));
      assume ((AREA_W'(i_job.state_out) + AREA_W'(STATE_AREA_BYTES)) <= (AREA_W'(1) << ADDR_W));
      assume ((AREA_W'(i_job.scratch_base) + AREA_W'(STRB_W)) <= (AREA_W'(1) << ADDR_W));
      if (i_save && (i_job.opcode == OPC_RESUME)) begin
        assume ((((AREA_W'(i_job.state_out) + AREA_W'(STATE_AREA_BYTES)) <= AREA_W'(i_job.state_in))
                 || ((AREA_W'(i_job.state_in) + AREA_W'(STATE_AREA_BYTES))
                     <= AREA_W'(i_job.state_out)))
                && (((AREA_W'(i_job.scratch_base) + AREA_W'(STRB_W)) <= AREA_W'(i_job.state_in))
                    || ((AREA_W'(i_job.state_in) + AREA_W'(STATE_AREA_BYTES))
                        <= AREA_W'(i_job.scratch_base))));
      end
      if (i_save) begin
        assume ((i_save_cmd.kind == STATE_ELIM) || (i_save_cmd.kind == STATE_ERASURES));
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  logic [1:0] op;

  assign op = u_dut.u_state_sva.op_r;

  c_clear_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done && (op == 2'd1) && (res == '0));

  c_load_header_bad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done && (op == 2'd2) && res.bad && !u_dut.u_state_sva.header_ok);

  c_save_bitmap_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (op == 2'd3) && u_dut.u_state_sva.i_built_valid);

endmodule
