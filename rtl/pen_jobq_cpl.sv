// ============================================================================
// pen_jobq_cpl.sv : completion record writer
// ============================================================================

module pen_jobq_cpl
  import pen_pkg::*;
  import pen_jobq_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  cfg_t                  i_cfg,
    input  logic                  i_halt,
    input  logic                  i_rec_valid,
    input  cpl_rec_t              i_rec,
    output logic                  o_rec_done,
    output logic     [ SEQ_W-1:0] o_rec_seq,
    output logic                  o_ring_error,
    output logic                  o_busy,
    output logic     [RING_W-1:0] o_cq_head,
    output logic                  o_cq_phase,
    output jq_evt_t               o_evt,
    output logic                  o_wr_req_valid,
    output wr_req_t               o_wr_req,
    input  logic                  i_wr_req_ready,
    output logic                  o_wr_beat_valid,
    output wr_beat_t              o_wr_beat,
    input  logic                  i_wr_beat_ready,
    input  logic                  i_wr_rsp_valid,
    input  wr_rsp_t               i_wr_rsp
);

  localparam int unsigned BEAT_LOG2 = $clog2(STRB_W);
  localparam int unsigned OFFSET_W = RING_W + REC_LOG2;
  localparam int unsigned HIGH_W = ADDR_W - OFFSET_W;

  cpl_state_e              state_r;
  cpl_state_e              state_nxt;
  cpl_rec_t                rec_r;
  cpl_rec_t                rec_nxt;
  logic       [ADDR_W-1:0] addr_r;
  logic       [ADDR_W-1:0] addr_nxt;
  logic       [ADDR_W-1:0] addr1_r;
  logic       [ADDR_W-1:0] addr1_nxt;
  logic                    req_pend_r;
  logic                    req_pend_nxt;
  logic                    beat_pend_r;
  logic                    beat_pend_nxt;
  logic       [RING_W-1:0] head_r;
  logic       [RING_W-1:0] head_nxt;
  logic                    phase_r;
  logic                    phase_nxt;
  jq_evt_t                 evt_nxt;
  jq_evt_t                 evt_r;

  // ==========================================================================
  // Ring state
  // ==========================================================================

  logic       [RING_W-1:0] mask;
  logic       [RING_W-1:0] head_inc;
  logic                    full;
  logic                    start;
  logic                    sending;
  logic                    req_take;
  logic                    beat_take;
  logic                    sent;

  assign mask      = ring_mask(i_cfg.cq_log2);
  assign head_inc  = (head_r + 1'b1) & mask;
  assign full      = (head_inc == (i_cfg.cq_tail & mask));
  assign start     = (state_r == CP_IDLE) && i_rec_valid && !i_halt && !full && !i_cfg.cq_reset;

  assign sending   = (state_r == CP_BEAT0) || (state_r == CP_BEAT1);
  assign req_take  = req_pend_r && i_wr_req_ready;
  assign beat_take = beat_pend_r && i_wr_beat_ready;
  assign sent      = sending && (req_take || !req_pend_r) && (beat_take || !beat_pend_r);

  // ==========================================================================
  // Record sequence
  // ==========================================================================

  // Beat addresses. Only the bits below the largest ring offset are summed
  // at the start of a record. The carry of that sum selects the upper base
  // bits or their increment, which is registered a cycle ahead, so no carry
  // chain spans the address. The ring base changes only together with a
  // ring reset (the ring registers are locked while the queue runs), and no
  // record starts in that cycle, so the increment is always of the current
  // base.
  logic [OFFSET_W-1:0] beat0_offset;
  logic [OFFSET_W-1:0] beat1_offset;
  logic [  OFFSET_W:0] beat0_low;
  logic [  OFFSET_W:0] beat1_low;
  logic [  HIGH_W-1:0] base_high;
  logic [  HIGH_W-1:0] base_high_inc_r;
  logic [  ADDR_W-1:0] beat0_addr;
  logic [  ADDR_W-1:0] beat1_addr;

  assign beat0_offset = OFFSET_W'(head_r) << REC_LOG2;
  assign beat1_offset = beat0_offset | (OFFSET_W'(1) << BEAT_LOG2);
  assign beat0_low = (OFFSET_W + 1)'(i_cfg.cq_base[OFFSET_W-1:0]) + (OFFSET_W + 1)'(beat0_offset);
  assign beat1_low = (OFFSET_W + 1)'(i_cfg.cq_base[OFFSET_W-1:0]) + (OFFSET_W + 1)'(beat1_offset);
  assign base_high = i_cfg.cq_base[ADDR_W-1:OFFSET_W];

  always_ff @(posedge i_clk) begin
    base_high_inc_r <= base_high + 1'b1;
  end

  assign beat0_addr = {beat0_low[OFFSET_W] ? base_high_inc_r : base_high, beat0_low[OFFSET_W-1:0]};
  assign beat1_addr = {beat1_low[OFFSET_W] ? base_high_inc_r : base_high, beat1_low[OFFSET_W-1:0]};

  always_comb begin
    state_nxt     = state_r;
    rec_nxt       = rec_r;
    addr_nxt      = addr_r;
    addr1_nxt     = addr1_r;
    req_pend_nxt  = req_pend_r && !req_take;
    beat_pend_nxt = beat_pend_r && !beat_take;
    head_nxt      = head_r;
    phase_nxt     = phase_r;
    evt_nxt       = '0;
    o_rec_done    = 1'b0;
    o_ring_error  = 1'b0;

    unique case (state_r)
      CP_IDLE: begin
        if (start) begin
          rec_nxt       = i_rec;
          addr_nxt      = beat0_addr;
          addr1_nxt     = beat1_addr;
          req_pend_nxt  = 1'b1;
          beat_pend_nxt = 1'b1;
          state_nxt     = CP_BEAT0;
        end
      end

      CP_BEAT0: begin
        if (sent) begin
          state_nxt = CP_RSP0;
        end
      end

      // beat 1 holds the phase bit, so it waits for the first response
      CP_RSP0: begin
        if (i_wr_rsp_valid) begin
          if (i_wr_rsp.bus_error) begin
            o_ring_error       = 1'b1;
            evt_nxt.ring_error = 1'b1;
            state_nxt          = CP_IDLE;
          end else begin
            addr_nxt      = addr1_r;
            req_pend_nxt  = 1'b1;
            beat_pend_nxt = 1'b1;
            state_nxt     = CP_BEAT1;
          end
        end
      end

      CP_BEAT1: begin
        if (sent) begin
          state_nxt = CP_RSP1;
        end
      end

      CP_RSP1: begin
        if (i_wr_rsp_valid) begin
          state_nxt = CP_IDLE;
          if (i_wr_rsp.bus_error) begin
            o_ring_error       = 1'b1;
            evt_nxt.ring_error = 1'b1;
          end else begin
            o_rec_done           = 1'b1;
            head_nxt             = head_inc;
            phase_nxt            = (head_inc == '0) ? !phase_r : phase_r;
            evt_nxt.done         = 1'b1;
            evt_nxt.irq          = rec_r.irq;
            evt_nxt.outcome      = rec_r.outcome;
            evt_nxt.recovered    = rec_r.res.recovered;
            evt_nxt.restored     = rec_r.res.restored;
            evt_nxt.unrecovered  = rec_r.res.unrecovered;
            evt_nxt.crc_failures = rec_r.res.crc_failures;
            evt_nxt.attempts     = rec_r.res.attempts;
            evt_nxt.located      = rec_r.res.located;
            evt_nxt.bus_error    = (rec_r.outcome == OUT_BUS_ERROR);
            evt_nxt.resume       = (rec_r.opcode == OPC_RESUME);
            evt_nxt.kept         = rec_r.res.kept;
          end
        end
      end

      default: state_nxt = CP_IDLE;
    endcase

    if (i_cfg.cq_reset) begin
      head_nxt  = '0;
      phase_nxt = 1'b1;
    end
  end

  // ==========================================================================
  // Record beats
  // ==========================================================================

  logic [DATA_W-1:0] beat0;
  logic [DATA_W-1:0] beat1;

  always_comb begin
    beat0          = '0;
    beat0[15:0]    = rec_r.seq;
    beat0[31:16]   = rec_r.tag;
    beat0[39:32]   = rec_r.opcode;
    beat0[47:40]   = rec_r.outcome;
    beat0[48]      = rec_r.res.cap_erasures;
    beat0[49]      = rec_r.res.cap_inact;
    beat0[63:56]   = rec_r.res.attempts;
    beat0[79:64]   = rec_r.res.recovered;
    beat0[95:80]   = rec_r.res.restored;
    beat0[111:96]  = rec_r.res.unrecovered;
    beat0[127:112] = rec_r.res.crc_failures;

    beat1          = '0;
    beat1[7:0]     = rec_r.res.inactivations;
    beat1[15:8]    = rec_r.res.rank;
    beat1[23:16]   = rec_r.res.located;
    beat1[31:24]   = rec_r.res.new_pivots;
    beat1[63:32]   = rec_r.cycles;
    beat1[79:64]   = 16'(rec_r.res.residual);
    beat1[95:80]   = 16'(rec_r.res.last_located);
    beat1[110:96]  = rec_r.res.arrivals_used;
    beat1[125:111] = rec_r.res.newly_determined;
    beat1[126]     = rec_r.res.kept;
    beat1[127]     = phase_r;
  end

  // Nothing transfers in the first cycle of a reset, before the flops clear
  assign o_wr_req_valid  = req_pend_r && i_rst_n;
  assign o_wr_req.addr   = addr_r;
  assign o_wr_req.beats  = WBEATS_W'(1);
  assign o_wr_beat_valid = beat_pend_r && i_rst_n;
  assign o_wr_beat.data  = (state_r == CP_BEAT1) ? beat1 : beat0;
  assign o_wr_beat.strb  = '1;
  assign o_wr_beat.last  = 1'b1;

  // ==========================================================================
  // Flops
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= CP_IDLE;
      req_pend_r  <= 1'b0;
      beat_pend_r <= 1'b0;
      head_r      <= '0;
      phase_r     <= 1'b1;
      evt_r       <= '0;
    end else begin
      state_r     <= state_nxt;
      req_pend_r  <= req_pend_nxt;
      beat_pend_r <= beat_pend_nxt;
      head_r      <= head_nxt;
      phase_r     <= phase_nxt;
      evt_r       <= evt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rec_r   <= rec_nxt;
    addr_r  <= addr_nxt;
    addr1_r <= addr1_nxt;
  end

  // Submission ring half of the configuration
  logic unused;
  assign unused     = ^{i_cfg.enable, i_cfg.sq_base, i_cfg.sq_log2, i_cfg.sq_tail, i_cfg.sq_reset};

  assign o_rec_seq  = rec_r.seq;
  assign o_busy     = (state_r != CP_IDLE);
  assign o_cq_head  = head_r;
  assign o_cq_phase = phase_r;
  assign o_evt      = evt_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // assertions and their helpers, never synthesized
  // verilator coverage_off
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_beat_valid && !i_wr_beat_ready |=> o_wr_beat_valid && $stable(
      o_wr_beat
  ));

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_rsp_valid |-> (state_r == CP_RSP0) || (state_r == CP_RSP1));

  a_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !full);

  a_cq_reset_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg.cq_reset |-> state_r == CP_IDLE);

  a_valid_in_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_pend_r || beat_pend_r) |-> sending);

  a_resume_with_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt.resume || o_evt.kept |-> o_evt.done);

  a_located_with_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_evt.located != '0) |-> o_evt.done);

  // The split beat addresses against whole sums
  a_base_high_inc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> base_high_inc_r == base_high + 1'b1);

  a_addr_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> (beat0_addr == i_cfg.cq_base + (ADDR_W'(head_r) << REC_LOG2)) &&
      (beat1_addr == i_cfg.cq_base + (ADDR_W'(head_r) << REC_LOG2) + (ADDR_W'(1) << BEAT_LOG2)));

  a_beat1_after_rsp0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CP_RSP0) && (state_nxt == CP_BEAT1) |-> i_wr_rsp_valid && !i_wr_rsp.bus_error);
  // verilator coverage_on
`endif

endmodule
