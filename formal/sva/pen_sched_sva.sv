// ============================================================================
// pen_sched_sva.sv : data-phase program checker bound into pen_sched
// ============================================================================

module pen_sched_sva
  import pen_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t   i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   i_start,
    input phase_e i_phase,
    input logic   i_done,
    input logic   i_op_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input xop_t   i_op
    /* verilator lint_on UNUSEDSIGNAL */
);

  // verilog_format: off
  localparam int unsigned AREA_W     = ADDR_W + 2;
  localparam int unsigned BEAT_SHIFT = 4;
  // verilog_format: on

  // ==========================================================================
  // Open phase and the job it started with
  // ==========================================================================

  logic   open_r;
  phase_e phase_r;
  job_t   job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= 1'b0;
      phase_r <= PH_DATA;
      job_r   <= '0;
    end else begin
      if (i_start) begin
        open_r  <= 1'b1;
        phase_r <= i_phase;
        job_r   <= i_job;
      end else if (i_done) begin
        open_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Scratch area of the job
  // ==========================================================================

  logic              store;
  logic              copy;
  logic [AREA_W-1:0] area_start;
  logic [AREA_W-1:0] area_end;
  logic [AREA_W-1:0] store_start;
  logic [AREA_W-1:0] store_end;

  assign store       = i_op_valid && (i_op.kind == XOP_STORE);
  assign copy        = i_op_valid && (i_op.kind == XOP_COPY);
  assign area_start  = AREA_W'(i_job.scratch_base);
  assign area_end    = area_start + AREA_W'(i_job.scratch_slots) * AREA_W'(i_job.stride);
  assign store_start = AREA_W'(i_op.addr);
  assign store_end   = store_start + (AREA_W'(i_op.beats) << BEAT_SHIFT);

  // ==========================================================================
  // Neighbour rules
  // ==========================================================================

  e_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start && open_r));

  e_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !open_r || (i_job == job_r));

  // ==========================================================================
  // Block slots of a CHECK job
  // ==========================================================================

  // Every decoded value of a CHECK job stays in scratch until the commit,
  // which copies it to its block slot
  p_op_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_op_valid || open_r);

  p_check_copy_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(copy && i_job.flags.check) || (phase_r == PH_COMMIT));

  p_check_store_scratch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(store && i_job.flags.check)
      || ((store_start >= area_start) && (store_end <= area_end) && (i_op.beats != '0)));

endmodule
