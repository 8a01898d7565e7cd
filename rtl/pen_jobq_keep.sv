// ============================================================================
// pen_jobq_keep.sv : state image steps and slot counts of KEEP jobs
// ============================================================================

module pen_jobq_keep
  import pen_pkg::*;
  import pen_jobq_pkg::*;
#(
    parameter int unsigned NEED_W = 17
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic            [IDENT_W-1:0] i_identity,
    input  job_t                          i_job,
    input  logic            [  CNT_W-1:0] i_erased,
    input  cres_t                         i_res,
    input  peel_sum_t                     i_peel_sum,
    input  state_info_t                   i_state_info,
    input  logic                          i_loaded,
    input  logic                          i_clear_go,
    input  logic                          i_load_go,
    input  logic                          i_save_go,
    output logic                          o_elim,
    output logic                          o_open_data,
    output logic                          o_chain_short,
    output logic            [ NEED_W-1:0] o_scratch_need,
    output logic                          o_state_clear,
    output logic                          o_state_load,
    output logic                          o_state_save,
    output state_save_cmd_t               o_state_save_cmd,
    output logic            [IDENT_W-1:0] o_state_identity
);

  logic                          elim_r;
  logic                          elim_nxt;
  logic                          clear_r;
  logic                          load_r;
  logic                          save_r;
  state_save_cmd_t               save_cmd_r;
  state_save_cmd_t               save_cmd_nxt;
  logic            [IDENT_W-1:0] identity_r;

  // ==========================================================================
  // Rules of the job
  // ==========================================================================

  logic                          resume;
  logic                          keep_rules;
  logic                          by_rank;

  assign resume = (i_job.opcode == OPC_RESUME);

  // A DECODE with KEEP, and a RESUME from an ERASURES image with or without
  // KEEP, keep the partial values of their open set in scratch
  assign keep_rules = ((i_job.opcode == OPC_DECODE) && i_job.flags.keep) || (resume && !elim_r);
  assign by_rank = keep_rules && (i_job.kind != KIND_RS) && !i_res.cap_erasures && !i_res.cap_inact;

  assign o_open_data = keep_rules && (i_job.kind != KIND_RS) && !i_peel_sum.cap_erasures &&
      !i_peel_sum.cap_inact && (i_peel_sum.erased > i_peel_sum.resolved);

  // ==========================================================================
  // Scratch slots
  // ==========================================================================

  logic [NEED_W-1:0] base_need;
  logic [NEED_W-1:0] chain_slots;

  // RS needs one slot an erased segment with trailers or CHECK, else none
  always_comb begin
    if (i_job.kind != KIND_RS) begin
      base_need = NEED_W'(i_erased) + NEED_W'(i_res.rank);
    end else if (i_job.flags.trailers || i_job.flags.check) begin
      base_need = NEED_W'(i_erased);
    end else begin
      base_need = '0;
    end
  end

  // Slot 0 holds the generation word, and an ELIM chain two slots an erased
  // variable of the job that numbered them
  assign chain_slots = NEED_W'(KEEP_GEN_SLOTS) + (NEED_W'(i_state_info.erased) << 1);

  always_comb begin
    if (elim_r) begin
      o_scratch_need = chain_slots + (NEED_W'(i_res.new_pivots) << 1);
    end else if (by_rank) begin
      o_scratch_need = NEED_W'(KEEP_GEN_SLOTS) + (NEED_W'(i_erased) << 1) + NEED_W'(i_res.rank);
    end else if (keep_rules) begin
      o_scratch_need = NEED_W'(KEEP_GEN_SLOTS) + base_need;
    end else begin
      o_scratch_need = base_need;
    end
  end

  assign o_chain_short = (i_state_info.kind == STATE_ELIM) && (i_state_info.open_count != '0) &&
      (NEED_W'(i_job.scratch_slots) < chain_slots);

  // ==========================================================================
  // Image and save command
  // ==========================================================================

  always_comb begin
    elim_nxt = elim_r;
    if (i_start) begin
      elim_nxt = 1'b0;
    end else if (i_loaded) begin
      elim_nxt = (i_state_info.kind == STATE_ELIM);
    end
  end

  // The image takes its counts from state-in for an ELIM RESUME
  always_comb begin
    save_cmd_nxt = save_cmd_r;
    if (i_save_go) begin
      save_cmd_nxt.kind          = (by_rank || elim_r) ? STATE_ELIM : STATE_ERASURES;
      save_cmd_nxt.source        = resume ? i_state_info.kind : STATE_NONE;
      save_cmd_nxt.erased        = elim_r ? i_state_info.erased : i_erased;
      save_cmd_nxt.inactivations = elim_r ? i_state_info.inactivations : i_res.inactivations;
    end
  end

  // ==========================================================================
  // Flops
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elim_r  <= 1'b0;
      clear_r <= 1'b0;
      load_r  <= 1'b0;
      save_r  <= 1'b0;
    end else begin
      elim_r  <= elim_nxt;
      clear_r <= i_clear_go;
      load_r  <= i_load_go;
      save_r  <= i_save_go;
    end
  end

  always_ff @(posedge i_clk) begin
    save_cmd_r <= save_cmd_nxt;
    if (i_start) begin
      identity_r <= i_identity;
    end
  end

  assign o_elim           = elim_r;
  assign o_state_clear    = clear_r;
  assign o_state_load     = load_r;
  assign o_state_save     = save_r;
  assign o_state_save_cmd = save_cmd_r;
  assign o_state_identity = identity_r;

  // Job fields that the slot counts and the image steps do not use
  logic unused;
  assign unused = ^{i_job.seq, i_job.profile, i_job.flags.irq, i_job.flags.restore_parity,
                    i_job.retry_limit, i_job.attempt, i_job.crc_erase, i_job.seg_size,
                    i_job.stride, i_job.block_base, i_job.erasure_addr, i_job.unrec_addr,
                    i_job.scratch_base, i_job.state_in, i_job.state_out, i_job.n, i_job.k,
                    i_job.m, i_res, i_peel_sum, i_state_info};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // assertions and their helpers, never synthesized
  // verilator coverage_off
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_clear_go, i_load_go, i_save_go}
  ));

  a_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear_r || load_r || save_r |-> !i_clear_go && !i_load_go && !i_save_go);

  a_save_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) save_r |=> $stable(
      save_cmd_r
  ) || i_save_go);

  a_elim_resume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) elim_r |-> resume);

  a_save_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    save_r |-> (save_cmd_r.kind == STATE_ELIM) || (save_cmd_r.kind == STATE_ERASURES));
  // verilator coverage_on
`endif

endmodule
