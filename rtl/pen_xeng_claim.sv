// ============================================================================
// pen_xeng_claim.sv : stripe claims of CRC fetches with epoch sweep
// ============================================================================

module pen_xeng_claim
  import pen_pkg::*;
#(
    parameter int unsigned SEGS = SEG_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // claim of a FETCH with crc at the intake register
    input  logic                i_lookup_valid,
    input  logic [   IDX_W-1:0] i_lookup_seg,
    input  logic [STRIPE_W-1:0] i_lookup_stripe,
    output logic                o_lookup_ready,
    output logic                o_result_valid,
    output logic                o_result_first,

    input  logic i_phase_end,
    output logic o_ecc_ce,
    output logic o_ecc_ue
);

  localparam int unsigned SEG_W = $clog2(SEGS);
  localparam int unsigned EPOCH_W = $clog2(SEGS + 1);
  localparam int unsigned NEXT_W = STRIPE_W + 1;
  localparam int unsigned STATE_W = EPOCH_W + NEXT_W;

  localparam logic [EPOCH_W-1:0] EPOCH_FIRST = EPOCH_W'(1);
  localparam logic [EPOCH_W-1:0] EPOCH_LAST = '1;
  localparam logic [SEG_W-1:0] SWEEP_LAST = SEG_W'(SEGS - 1);

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [NEXT_W-1:0]  next_stripe;
  } stripe_state_t;

  // ==========================================================================
  // Stripe-state RAM
  // ==========================================================================

  logic                      ram_req;
  logic                      ram_we;
  logic          [SEG_W-1:0] ram_addr;
  stripe_state_t             ram_wdata;
  stripe_state_t             ram_rdata;
  logic                      ram_rvalid;
  logic                      ram_ce;
  logic                      ram_ue;

  pen_ecc_sp #(
      .DEPTH(SEGS),
      .WIDTH(STATE_W)
  ) u_stripe_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (ram_req),
      .i_we    (ram_we),
      .i_addr  (ram_addr),
      .i_wdata (ram_wdata),
      .o_rvalid(ram_rvalid),
      .o_rdata (ram_rdata),
      .o_ce    (ram_ce),
      .o_ue    (ram_ue)
  );

  // ==========================================================================
  // Lookup and claim write
  // ==========================================================================

  logic                pending_r;
  logic [   SEG_W-1:0] look_seg_r;
  logic [STRIPE_W-1:0] look_stripe_r;
  logic [ EPOCH_W-1:0] epoch_r;
  logic                first_pass_r;
  logic [   SEG_W-1:0] sweep_addr_r;
  logic                lookup_issue;
  logic [  NEXT_W-1:0] stored_next;
  logic                first;
  logic                claim_write;
  logic                repair_write;
  logic                rewrite;
  logic [ EPOCH_W-1:0] stored_epoch;

  // Until the first sweep after reset has passed a word, the word is unknown
  assign o_lookup_ready = !pending_r && (!first_pass_r || i_lookup_seg < IDX_W'(sweep_addr_r));
  assign lookup_issue = i_lookup_valid && o_lookup_ready;

  assign stored_next = ram_rdata.epoch == epoch_r ? ram_rdata.next_stripe : '0;
  assign first = ram_rvalid && !ram_ue && stored_next == NEXT_W'(look_stripe_r);
  assign claim_write = first;

  // An uncorrectable word is written back as stale, so that it fails only the
  // attempt whose claim met it and not every later one until the sweep passes
  assign repair_write = ram_rvalid && ram_ue;

  // A corrected word that the read does not claim is written back, or each
  // later read would count the flip again. A stale word goes back as epoch
  // 0, as the sweep writes it, because the sweep may have passed the word
  // since the read and must not have its clear undone.
  assign rewrite = ram_rvalid && ram_ce && !first;
  assign stored_epoch = ram_rdata.epoch == epoch_r ? epoch_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (lookup_issue) begin
      pending_r <= 1'b1;
    end else if (ram_rvalid) begin
      pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_issue) begin
      look_seg_r    <= SEG_W'(i_lookup_seg);
      look_stripe_r <= i_lookup_stripe;
    end
  end

  assign o_result_valid = ram_rvalid;
  assign o_result_first = first;

  // ==========================================================================
  // Epoch and sweep
  // ==========================================================================

  // A word written in this attempt stops the sweep until the END, except in
  // the first pass after reset, when every claim lies below the pointer.
  logic written_r;
  logic sweep_write;

  assign sweep_write = !lookup_issue && !claim_write && !repair_write && !rewrite &&
      (first_pass_r || !written_r || i_phase_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r      <= EPOCH_FIRST;
      first_pass_r <= 1'b1;
      sweep_addr_r <= '0;
      written_r    <= 1'b0;
    end else begin
      if (sweep_write) begin
        sweep_addr_r <= sweep_addr_r == SWEEP_LAST ? '0 : sweep_addr_r + 1'b1;
        if (sweep_addr_r == SWEEP_LAST) begin
          first_pass_r <= 1'b0;
        end
      end
      if (i_phase_end) begin
        epoch_r   <= epoch_r == EPOCH_LAST ? EPOCH_FIRST : epoch_r + 1'b1;
        written_r <= 1'b0;
      end else if (claim_write) begin
        written_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // RAM port: lookup, then claim or repair write, then sweep
  // ==========================================================================

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = sweep_addr_r;
    ram_wdata = '{epoch: '0, next_stripe: '0};
    if (lookup_issue) begin
      ram_req  = 1'b1;
      ram_addr = SEG_W'(i_lookup_seg);
    end else if (claim_write) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = look_seg_r;
      ram_wdata = '{epoch: epoch_r, next_stripe: NEXT_W'(look_stripe_r) + 1'b1};
    end else if (repair_write) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = look_seg_r;
    end else if (rewrite) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = look_seg_r;
      ram_wdata = '{epoch: stored_epoch, next_stripe: stored_next};
    end else if (sweep_write) begin
      ram_req = 1'b1;
      ram_we  = 1'b1;
    end
  end

  assign o_ecc_ce = ram_rvalid && ram_ce;
  assign o_ecc_ue = ram_rvalid && ram_ue;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_one_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_issue |-> !pending_r);

  a_no_lookup_at_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(lookup_issue && (claim_write || repair_write || rewrite)));

  a_claim_or_repair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {claim_write, repair_write, rewrite}
  ));

  // every corrected or uncorrectable word read is written again at once
  a_flip_written_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_rvalid && (ram_ce || ram_ue) |-> ram_req && ram_we && (ram_addr == look_seg_r));

  // a current word is written back only while the sweep is stopped
  a_rewrite_current_swept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rewrite && (stored_epoch != '0) |-> written_r || first_pass_r);

  a_rvalid_for_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_rvalid |-> pending_r);

  a_phase_end_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_phase_end |-> !pending_r && !i_lookup_valid);

  // the sweep steps at every END, which bounds the age of any current word
  a_sweep_at_phase_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_phase_end |-> sweep_write);

  a_first_pass_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (claim_write || repair_write || rewrite) && first_pass_r |-> look_seg_r < sweep_addr_r);

endmodule
