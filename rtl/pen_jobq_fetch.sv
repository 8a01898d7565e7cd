// ============================================================================
// pen_jobq_fetch.sv : descriptor fetch and descriptor checks
// ============================================================================

module pen_jobq_fetch
  import pen_pkg::*;
  import pen_jobq_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  cfg_t                     i_cfg,
    input  logic                     i_halt,
    input  logic     [CTX_CNT_W-1:0] i_free,
    output logic                     o_reserve,
    output logic     [CTX_CNT_W-1:0] o_reserve_count,
    output logic     [   RING_W-1:0] o_sq_head,
    output logic                     o_rd_req_valid,
    output rd_req_t                  o_rd_req,
    input  logic                     i_rd_req_ready,
    input  logic                     i_rd_rsp_valid,
    input  rd_rsp_t                  i_rd_rsp,
    output logic                     o_rd_rsp_ready,
    output logic                     o_fill_valid,
    output desc_t                    o_fill_desc,
    output logic                     o_fill_done,
    output outcome_e                 o_fill_outcome
);

  localparam int unsigned OFFSET_W = RING_W + DESC_LOG2;
  localparam int unsigned HIGH_W = ADDR_W - OFFSET_W;

  // ==========================================================================
  // Request
  // ==========================================================================

  logic [   RING_W-1:0] next_r;
  logic [   RING_W-1:0] next_nxt;
  logic [   RING_W-1:0] head_r;
  logic [   RING_W-1:0] head_nxt;
  logic                 req_valid_r;
  logic                 req_valid_nxt;
  logic [   ADDR_W-1:0] req_addr_r;
  logic [   ADDR_W-1:0] req_addr_nxt;
  logic [CTX_CNT_W-1:0] req_count_r;
  logic [CTX_CNT_W-1:0] req_count_nxt;

  logic [   RING_W-1:0] mask;
  logic [   RING_W-1:0] posted;
  logic [     RING_W:0] until_wrap;
  logic [CTX_CNT_W-1:0] posted_clamped;
  logic [CTX_CNT_W-1:0] wrap_clamped;
  logic [CTX_CNT_W-1:0] ring_count;
  logic [CTX_CNT_W-1:0] ring_count_r;
  logic                 ring_count_ok_r;
  logic [CTX_CNT_W-1:0] count;
  logic                 issue;

  assign mask = ring_mask(i_cfg.sq_log2);
  assign posted = (i_cfg.sq_tail - next_r) & mask;
  assign until_wrap = (RING_W + 1)'(mask) + 1'b1 - (RING_W + 1)'(next_r);

  // Counts are clamped to the context count before the minimum is taken
  assign posted_clamped = (posted >= RING_W'(CONTEXTS)) ? CTX_CNT_W'(CONTEXTS) : CTX_CNT_W'(posted);
  assign wrap_clamped = (until_wrap >= (RING_W + 1)'(CONTEXTS)) ? CTX_CNT_W'(CONTEXTS) :
      CTX_CNT_W'(until_wrap);

  assign ring_count = (wrap_clamped < posted_clamped) ? wrap_clamped : posted_clamped;

  // The ring count is registered, so that the ring subtraction and clamps
  // stay out of the reserve path. It is stale after an issue or a ring reset
  // moves the fetch pointer, and is not used in the cycle that follows. A
  // tail written since only adds entries, which the next request takes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_count_ok_r <= 1'b0;
    end else begin
      ring_count_ok_r <= !issue && !i_cfg.sq_reset;
    end
  end

  always_ff @(posedge i_clk) begin
    ring_count_r <= ring_count;
  end

  assign count = (i_free < ring_count_r) ? i_free : ring_count_r;

  assign issue = !req_valid_r && i_cfg.enable && !i_halt && !i_cfg.sq_reset && ring_count_ok_r &&
      (ring_count_r != '0) && (i_free != '0);

  // Request address. The bits below the largest ring offset are summed at
  // the issue, and their carry selects the upper base bits or their
  // increment, registered a cycle ahead. The ring base changes only together
  // with a ring reset, and no request issues in that cycle, so the increment
  // is always of the current base.
  logic [OFFSET_W-1:0] next_offset;
  logic [  OFFSET_W:0] next_low;
  logic [  HIGH_W-1:0] base_high;
  logic [  HIGH_W-1:0] base_high_inc_r;
  logic [  ADDR_W-1:0] next_addr;

  assign next_offset = OFFSET_W'(next_r) << DESC_LOG2;
  assign next_low = (OFFSET_W + 1)'(i_cfg.sq_base[OFFSET_W-1:0]) + (OFFSET_W + 1)'(next_offset);
  assign base_high = i_cfg.sq_base[ADDR_W-1:OFFSET_W];
  assign next_addr = {next_low[OFFSET_W] ? base_high_inc_r : base_high, next_low[OFFSET_W-1:0]};

  always_ff @(posedge i_clk) begin
    base_high_inc_r <= base_high + 1'b1;
  end

  always_comb begin
    next_nxt      = next_r;
    req_valid_nxt = req_valid_r;
    req_addr_nxt  = req_addr_r;
    req_count_nxt = req_count_r;

    if (issue) begin
      req_valid_nxt = 1'b1;
      req_addr_nxt  = next_addr;
      req_count_nxt = count;
      next_nxt      = (next_r + RING_W'(count)) & mask;
    end else if (req_valid_r && i_rd_req_ready) begin
      req_valid_nxt = 1'b0;
    end

    if (i_cfg.sq_reset) begin
      next_nxt = '0;
    end
  end

  assign o_reserve       = issue;
  assign o_reserve_count = count;
  assign o_sq_head       = head_r;
  // Nothing transfers in the first cycle of a reset, before the flops clear
  assign o_rd_req_valid  = req_valid_r && i_rst_n;
  assign o_rd_req.addr   = req_addr_r;
  assign o_rd_req.beats  = BEATS_W'(req_count_r) << BEAT_W;

  // ==========================================================================
  // Descriptor assembly
  // ==========================================================================

  logic  [BEAT_W-1:0] beat_r;
  logic  [BEAT_W-1:0] beat_nxt;
  logic               bus_error_r;
  logic               bus_error_nxt;
  logic               ecc_error_r;
  logic               ecc_error_nxt;
  desc_t              desc_r;
  desc_t              desc_nxt;
  logic               ready_r;
  logic               take;
  logic               last_beat;
  logic  [      31:0] word0;
  logic  [      31:0] word1;
  logic  [      31:0] word2;
  logic  [      31:0] word3;

  assign take      = i_rd_rsp_valid && o_rd_rsp_ready;
  assign last_beat = take && (beat_r == BEAT_W'(DESC_BEATS - 1));
  assign word0     = i_rd_rsp.data[31:0];
  assign word1     = i_rd_rsp.data[63:32];
  assign word2     = i_rd_rsp.data[95:64];
  assign word3     = i_rd_rsp.data[127:96];

  always_comb begin
    beat_nxt      = beat_r;
    bus_error_nxt = bus_error_r;
    ecc_error_nxt = ecc_error_r;
    desc_nxt      = desc_r;

    if (take) begin
      beat_nxt      = beat_r + 1'b1;
      bus_error_nxt = bus_error_r || i_rd_rsp.bus_error;
      ecc_error_nxt = ecc_error_r || i_rd_rsp.ecc_error;
      unique case (beat_r)
        2'd0: begin
          desc_nxt.opcode               = word0[7:0];
          desc_nxt.profile              = word0[9:8];
          desc_nxt.tag                  = word0[31:16];
          desc_nxt.flags.trailers       = word1[0];
          desc_nxt.flags.restore_parity = word1[1];
          desc_nxt.flags.irq            = word1[2];
          desc_nxt.flags.check          = word1[3];
          desc_nxt.flags.keep           = word1[4];
          desc_nxt.retry_limit          = word1[11:8];
          desc_nxt.seg_size             = word2[SIZE_W-1:0];
          desc_nxt.edge_base            = word2[EDGE_W-1:0];
          desc_nxt.stride               = word3[STRIDE_W-1:0];
          desc_nxt.ptr_base             = word3[PTR_W-1:0];
        end
        2'd1: begin
          desc_nxt.block_base   = i_rd_rsp.data[ADDR_W-1:0];
          desc_nxt.erasure_addr = i_rd_rsp.data[64+:ADDR_W];
        end
        2'd2: begin
          desc_nxt.unrec_addr   = i_rd_rsp.data[ADDR_W-1:0];
          desc_nxt.scratch_base = i_rd_rsp.data[64+:ADDR_W];
        end
        default: begin
          bus_error_nxt = 1'b0;
          ecc_error_nxt = 1'b0;
        end
      endcase
    end
  end

  // SQ_HEAD passes an entry only once its last beat is on chip, so software
  // never rewrites an entry that is still being read.
  always_comb begin
    head_nxt = head_r;
    if (last_beat) begin
      head_nxt = (head_r + 1'b1) & mask;
    end
    if (i_cfg.sq_reset) begin
      head_nxt = '0;
    end
  end

  // ==========================================================================
  // Descriptor checks
  // ==========================================================================

  logic                opcode_known;
  logic                coding;
  logic                decode;
  logic                encode;
  logic                resume;
  logic                load;
  logic                size_bad;
  logic                stride_bad;
  logic                align_bad;
  logic                flags_bad;
  logic                state_bad;
  logic                desc_bad;
  logic                read_bus_error;
  logic                read_ecc_error;
  logic [STRIDE_W-1:0] size_wide;
  logic [  ADDR_W-1:0] state_in;
  logic [  ADDR_W-1:0] state_out;
  logic [        15:0] slots;

  assign opcode_known = (desc_r.opcode >= OPC_LOAD) && (desc_r.opcode <= OPC_RESUME);
  assign decode = (desc_r.opcode == OPC_DECODE);
  assign encode = (desc_r.opcode == OPC_ENCODE);
  assign resume = (desc_r.opcode == OPC_RESUME);
  assign coding = decode || encode || resume;
  assign load = (desc_r.opcode == OPC_LOAD);
  assign size_wide = STRIDE_W'(desc_r.seg_size);

  // Fields of beat 3, checked as the beat arrives
  assign state_in = {i_rd_rsp.data[55:48], i_rd_rsp.data[95:64]};
  assign state_out = {i_rd_rsp.data[63:56], i_rd_rsp.data[127:96]};
  assign slots = i_rd_rsp.data[15:0];

  assign size_bad = (desc_r.seg_size == '0) || (desc_r.seg_size > SIZE_W'(SIZE_MAX)) ||
      (desc_r.seg_size[3:0] != 4'd0);
  assign stride_bad = (desc_r.stride[3:0] != 4'd0) || (desc_r.stride < size_wide) ||
      (desc_r.flags.trailers && (desc_r.stride < size_wide + STRIDE_W'(16)));
  assign align_bad = (desc_r.block_base[3:0] != 4'd0) || (desc_r.unrec_addr[3:0] != 4'd0) ||
      (desc_r.scratch_base[3:0] != 4'd0) ||
      ((decode || resume) && (desc_r.erasure_addr[3:0] != 4'd0));

  assign flags_bad = (encode && (desc_r.flags.check || desc_r.flags.keep)) ||
      (resume && desc_r.flags.check) || (decode && desc_r.flags.check && desc_r.flags.keep);

  // State areas and the generation word of a chain
  assign state_bad = (resume && (state_in[3:0] != 4'd0)) ||
      ((decode || resume) && desc_r.flags.keep && (state_out[3:0] != 4'd0)) ||
      ((resume || (decode && desc_r.flags.keep)) && (slots == '0));

  assign desc_bad = !opcode_known || (coding && (size_bad || stride_bad || align_bad)) ||
      (load && (desc_r.block_base[3:0] != 4'd0)) || flags_bad || state_bad;

  assign read_bus_error = bus_error_r || i_rd_rsp.bus_error;
  assign read_ecc_error = ecc_error_r || i_rd_rsp.ecc_error;

  always_comb begin
    o_fill_desc               = desc_r;
    o_fill_desc.scratch_slots = slots;
    o_fill_desc.target        = i_rd_rsp.data[32+:SEQ_W];
    o_fill_desc.state_in      = state_in;
    o_fill_desc.state_out     = state_out;

    // A descriptor that could not be read is reported with opcode and tag 0.
    // Its flags are unknown, so its record always sets IRQ_STATUS.DONE.
    if (read_bus_error || read_ecc_error) begin
      o_fill_desc.opcode    = '0;
      o_fill_desc.tag       = '0;
      o_fill_desc.flags     = '0;
      o_fill_desc.flags.irq = 1'b1;
    end

    if (read_bus_error) begin
      o_fill_outcome = OUT_BUS_ERROR;
    end else if (read_ecc_error) begin
      o_fill_outcome = OUT_ECC_ERROR;
    end else begin
      o_fill_outcome = OUT_BAD_DESC;
    end
  end

  assign o_fill_valid   = last_beat;
  assign o_fill_done    = read_bus_error || read_ecc_error || desc_bad;
  assign o_rd_rsp_ready = ready_r && i_rst_n;

  // Reserved descriptor bits and the completion ring half of the configuration
  logic unused;
  assign unused = ^{word0[15:10], word1[31:12], word1[7:5], word2[31:SIZE_W], word3[31:STRIDE_W],
                    i_cfg.cq_base, i_cfg.cq_log2, i_cfg.cq_tail, i_cfg.cq_reset};

  // ==========================================================================
  // Flops
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r      <= '0;
      head_r      <= '0;
      req_valid_r <= 1'b0;
      req_count_r <= '0;
      beat_r      <= '0;
      bus_error_r <= 1'b0;
      ecc_error_r <= 1'b0;
      ready_r     <= 1'b0;
    end else begin
      next_r      <= next_nxt;
      head_r      <= head_nxt;
      req_valid_r <= req_valid_nxt;
      req_count_r <= req_count_nxt;
      beat_r      <= beat_nxt;
      bus_error_r <= bus_error_nxt;
      ecc_error_r <= ecc_error_nxt;
      ready_r     <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    req_addr_r <= req_addr_nxt;
    desc_r     <= desc_nxt;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // assertions and their helpers, never synthesized
  // verilator coverage_off
  logic [BEATS_W:0] beats_due_r;
  logic [BEATS_W:0] beats_issued;

  assign beats_issued = (req_valid_r && i_rd_req_ready) ? (BEATS_W + 1)'(o_rd_req.beats) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_due_r <= '0;
    end else begin
      beats_due_r <= beats_due_r + beats_issued - (BEATS_W + 1)'(take);
    end
  end

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_req_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> (count != '0) && (count <= i_free) && (RING_W'(count) <= posted));

  // The split request address against the whole sum
  a_base_high_inc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> base_high_inc_r == base_high + 1'b1);

  a_addr_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> next_addr == i_cfg.sq_base + (ADDR_W'(next_r) << DESC_LOG2));

  a_ring_count_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> (ring_count_r <= ring_count));

  a_req_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> (RING_W + 1)'(next_r) + (RING_W + 1)'(count) <= (RING_W + 1)'(mask) + 1'b1);

  // entries between SQ_HEAD and the fetch pointer are exactly those in flight
  logic [RING_W-1:0] entries_in_flight;
  logic [ BEATS_W:0] beats_in_flight;

  assign entries_in_flight = (next_r - head_r) & mask;
  assign beats_in_flight = beats_due_r + (req_valid_r ? (BEATS_W + 1)'(o_rd_req.beats) : '0) +
      (BEATS_W + 1)'(beat_r);

  a_head_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((BEATS_W + 1)'(entries_in_flight) << BEAT_W) == beats_in_flight);

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp_valid |-> beats_due_r != '0);

  a_rsp_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && i_rd_rsp.last |-> (beat_r == BEAT_W'(DESC_BEATS - 1)));

  a_sq_reset_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cfg.sq_reset |-> !req_valid_r && (beats_due_r == '0));
  // verilator coverage_on
`endif

endmodule
