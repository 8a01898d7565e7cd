// ============================================================================
// pen_sched_fv.sv : proof harness of the data-phase program
// ============================================================================

// Every job of the proof is a binary CHECK job of at most MAX_ERASED erased
// segments, so the checker's block slot rules are never vacuous.
module pen_sched_fv
  import pen_pkg::*;
  import pen_sched_pkg::*;
#(
    parameter int unsigned MAX_ERASED = 4,
    parameter int unsigned MAX_RANK   = 2,
    parameter int unsigned MAX_LEN    = 4,
    parameter int unsigned MAX_SIZE   = 512
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input job_t        i_job,
    input logic        i_start,
    input phase_e      i_phase,
    input logic        i_failed,
    input logic        i_unknown,
    input logic        i_abort,
    input logic        i_rs_ok,
    input peel_sum_t   i_peel_sum,
    input logic        i_rec_req_ready,
    input logic        i_rec_rsp_valid,
    input rec_t        i_rec_rsp,
    input logic        i_rec_rsp_ecc,
    input logic        i_var_req_ready,
    input logic        i_var_rsp_valid,
    input vstate_t     i_var_rsp,
    input logic        i_var_rsp_ecc,
    input logic        i_dq_rsp_valid,
    input dense_info_t i_dq_rsp,
    input logic        i_row_req_ready,
    input logic        i_row_rsp_valid,
    input lk_rsp_t     i_row_rsp,
    input logic        i_m_rsp_valid,
    input gfm_rsp_t    i_m_rsp,
    input logic        i_op_ready,
    input logic        i_xdone,
    input xres_t       i_xres,
    input logic        i_check_failed
);

  // verilog_format: off
  localparam int unsigned OUT_W = 4;
  // verilog_format: on

  // The initial value marks the first cycle of the proof, which starts in reset

  /* verilator lint_off PROCASSINIT */
  logic first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ==========================================================================
  // Unit, with the checker of pen_sched_bind.sv
  // ==========================================================================

  logic     rec_req_valid;
  logic     var_req_valid;
  logic     dq_valid;
  logic     row_req_valid;
  logic     row_rsp_ready;
  logic     m_req_valid;
  gfm_req_t m_req;

  pen_sched u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (i_job),
      .i_start        (i_start),
      .i_phase        (i_phase),
      .i_failed       (i_failed),
      .i_unknown      (i_unknown),
      .o_done         (),
      .o_res          (),
      .i_abort        (i_abort),
      .i_rs_ok        (i_rs_ok),
      .i_peel_sum     (i_peel_sum),
      .i_state_info   ('0),
      .i_resume_sum   ('0),
      .i_pivots       ('0),
      .o_rec_req_valid(rec_req_valid),
      .o_rec_req      (),
      .i_rec_req_ready(i_rec_req_ready),
      .i_rec_rsp_valid(i_rec_rsp_valid),
      .i_rec_rsp      (i_rec_rsp),
      .i_rec_rsp_ecc  (i_rec_rsp_ecc),
      .o_var_req_valid(var_req_valid),
      .o_var_req      (),
      .i_var_req_ready(i_var_req_ready),
      .i_var_rsp_valid(i_var_rsp_valid),
      .i_var_rsp      (i_var_rsp),
      .i_var_rsp_ecc  (i_var_rsp_ecc),
      .o_dq_valid     (dq_valid),
      .o_dq_index     (),
      .i_dq_rsp_valid (i_dq_rsp_valid),
      .i_dq_rsp       (i_dq_rsp),
      .o_row_req_valid(row_req_valid),
      .o_row_req      (),
      .i_row_req_ready(i_row_req_ready),
      .i_row_rsp_valid(i_row_rsp_valid),
      .i_row_rsp      (i_row_rsp),
      .o_row_rsp_ready(row_rsp_ready),
      .o_vr_valid     (),
      .o_vr_ordinal   (),
      .i_vr_ready     (1'b0),
      .i_vr_rsp_valid (1'b0),
      .i_vr_rsp       ('0),
      .i_vr_rsp_ecc   (1'b0),
      .o_m_req_valid  (m_req_valid),
      .o_m_req        (m_req),
      .i_m_rsp_valid  (i_m_rsp_valid),
      .i_m_rsp        (i_m_rsp),
      .o_op_valid     (),
      .o_op           (),
      .i_op_ready     (i_op_ready),
      .i_xdone        (i_xdone),
      .i_xres         (i_xres),
      .i_check_failed (i_check_failed)
  );

  // ==========================================================================
  // Reads in flight on the record, variable state and row list ports
  // ==========================================================================

  logic      [OUT_W-1:0] rec_out_r;
  logic      [OUT_W-1:0] var_out_r;
  logic      [OUT_W-1:0] row_out_r;
  logic                  dq_due_r;
  logic                  m_due_r;
  peel_sum_t             sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_out_r <= '0;
      var_out_r <= '0;
      row_out_r <= '0;
      dq_due_r  <= 1'b0;
      m_due_r   <= 1'b0;
      sum_r     <= '0;
    end else begin
      rec_out_r <= rec_out_r + OUT_W'(rec_req_valid && i_rec_req_ready) - OUT_W'(i_rec_rsp_valid);
      var_out_r <= var_out_r + OUT_W'(var_req_valid && i_var_req_ready) - OUT_W'(i_var_rsp_valid);
      row_out_r <= row_out_r + OUT_W'(row_req_valid && i_row_req_ready)
          - OUT_W'(i_row_rsp_valid && row_rsp_ready);
      dq_due_r <= dq_valid;
      m_due_r <= m_req_valid;
      if (i_start) begin
        sum_r <= i_peel_sum;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic open;

  assign open = u_dut.u_sched_sva.open_r;

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      // phases one at a time, each with the job and summary it started with
      if (i_start) begin
        assume (!open);
      end
      if (open) begin
        assume (i_job == u_dut.u_sched_sva.job_r);
        assume (i_peel_sum == sum_r);
      end

      // a binary CHECK job whose scratch area passed the job queue's check
      assume (i_job.flags.check && (i_job.kind != KIND_RS) && (i_job.opcode == OPC_DECODE));
      assume (!i_job.flags.keep);  // the descriptor checks refuse CHECK with KEEP
      assume ((i_job.seg_size[3:0] == '0) && (i_job.seg_size != '0));
      assume (i_job.seg_size <= SIZE_W'(MAX_SIZE));
      assume ((i_job.stride[3:0] == '0) && (STRIDE_W'(i_job.seg_size) <= i_job.stride));
      assume (i_peel_sum.erased <= CNT_W'(MAX_ERASED));
      assume (i_peel_sum.inactivations <= INACT_W'(MAX_RANK));
      assume (i_peel_sum.rank <= i_peel_sum.inactivations);
      assume (i_peel_sum.rec_len <= (REC_W + 1)'(MAX_LEN));
      assume ((32'(i_peel_sum.rec_len) + 32'(i_peel_sum.inactivations)) <= 32'(i_peel_sum.erased));
      assume (i_peel_sum.rec_first <= i_peel_sum.rec_len);
      assume (i_peel_sum.residual <= CNT_W'(MAX_LEN));
      assume ((32'(i_peel_sum.erased) + 32'(i_peel_sum.rank)) <= 32'(i_job.scratch_slots));
      assume ((42'(i_job.scratch_base) + 42'(i_job.scratch_slots) * 42'(i_job.stride))
              <= (42'(1) << ADDR_W));

      // responses only to reads in flight, ordinals below the erased count
      // or 0
      if (i_rec_rsp_valid) begin
        assume (rec_out_r != '0);
      end
      if (i_var_rsp_valid) begin
        assume (var_out_r != '0);
      end
      if (i_var_rsp_valid) begin
        assume ((CNT_W'(i_var_rsp.ordinal) < i_peel_sum.erased) || (i_var_rsp.ordinal == '0));
      end
      if (i_row_rsp_valid) begin
        assume (row_out_r != '0);
      end
      if (i_dq_rsp_valid) begin
        assume (dq_due_r);
      end
      if (i_m_rsp_valid) begin
        assume (m_due_r);
      end
    end
  end

  // ==========================================================================
  // Reachability of the checked operations
  // ==========================================================================

  c_data_store :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.o_op_valid && (u_dut.o_op.kind == XOP_STORE)
      && (u_dut.u_sched_sva.phase_r == PH_DATA));

  c_commit_copy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.o_op_valid && (u_dut.o_op.kind == XOP_COPY));

  logic unused;
  assign unused = ^{m_req};

endmodule
