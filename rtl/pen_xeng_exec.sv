// ============================================================================
// pen_xeng_exec.sv : operation queue, step sequencer and MAC lanes
// ============================================================================

module pen_xeng_exec
  import pen_pkg::*;
#(
    parameter int unsigned DEPTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_error,
    input logic i_trailers,

    // accepted operations in program order
    input  logic i_push,
    input  xop_t i_push_op,
    output logic o_room,
    output logic o_source_first,

    // read data of FETCH and COPY, in issue order, counted by the operation
    input  logic    i_rd_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_rsp_t i_rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    o_rd_rsp_ready,

    // CRC check unit
    output logic o_crc_beat_valid,
    input  logic i_crc_beat_ready,

    // write gather
    input  logic                 i_gather_beat_room,
    input  logic                 i_gather_cmd_room,
    output logic                 o_gather_reserve_beat,
    output logic                 o_gather_reserve_cmd,
    output logic                 o_gather_valid,
    output logic    [DATA_W-1:0] o_gather_data,
    output logic                 o_gather_bad,
    output logic                 o_gather_first,
    output logic                 o_gather_last,
    output wr_req_t              o_gather_cmd,

    // TEST results, one a TEST in program order
    output logic                                   o_test_valid,
    output logic                                   o_test_nonzero,
    output logic                                   o_test_bad,
    output logic [                      IDX_W-1:0] o_test_check,
    output logic [                   STRIPE_W-1:0] o_test_stripe,
    output logic [$clog2(STRIPE_BEATS*STRB_W)-1:0] o_test_first_byte,
    output logic [                       GF_W-1:0] o_test_first_value,

    output logic       o_at_end,
    output logic [2:0] o_ecc_ce,
    output logic [2:0] o_ecc_ue
);

  localparam int unsigned QPTR_W = $clog2(DEPTH);
  localparam int unsigned BANK_W = $clog2(LANES);
  localparam int unsigned WORDS = SLOTS / LANES * STRIPE_BEATS;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned BEAT_W = $clog2(STRIPE_BEATS);
  localparam int unsigned BURST_W = $clog2(WR_BURST_MAX);
  localparam int unsigned LANE_W = $clog2(STRB_W);
  localparam int unsigned POS_W = BEAT_W + LANE_W;
  localparam logic [31:0] CRC_PRESET = 32'hFFFF_FFFF;

  // ==========================================================================
  // Operation queue
  // ==========================================================================

  xop_t [ DEPTH-1:0] queue_r;
  logic [QPTR_W-1:0] head_r;
  logic [QPTR_W-1:0] tail_r;
  logic [  QPTR_W:0] count_r;
  logic [  QPTR_W:0] pop_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        tail_r <= tail_r + 1'b1;
      end
      head_r  <= head_r + QPTR_W'(pop_count);
      count_r <= count_r + (QPTR_W + 1)'(i_push) - pop_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      queue_r[tail_r] <= i_push_op;
    end
  end

  assign o_room = count_r < (QPTR_W + 1)'(DEPTH);

  // ==========================================================================
  // Source use of each chain
  // ==========================================================================

  // A group applies its source unless every valid lane loads coefficient 0.
  // The read of a chain whose groups are all such clears is skipped, because
  // its source may be a slot that was never written and reads as uncorrectable.
  function automatic logic applies_source(input logic crc_fetch, input logic [LANES-1:0] valid,
                                          input logic [LANES-1:0] load,
                                          input logic [LANES-1:0][GF_W-1:0] coef);
    logic applies;
    applies = crc_fetch;
    for (int lane = 0; lane < LANES; lane++) begin
      if (valid[lane] && (!load[lane] || coef[lane] != '0)) begin
        applies = 1'b1;
      end
    end
    return applies;
  endfunction

  logic [ DEPTH-1:0] unit_source_r;
  logic [ DEPTH-1:0] unit_decided_r;
  logic              chain_open_r;
  logic              chain_source_r;
  logic [QPTR_W-1:0] chain_head_r;
  logic              push_groups;
  logic              push_source;
  logic              push_new;

  assign push_groups = i_push_op.kind inside {XOP_FETCH, XOP_SLOT};
  assign push_source = !push_groups || applies_source(
      i_push_op.kind == XOP_FETCH && i_push_op.crc,
      i_push_op.grp.valid,
      i_push_op.grp.load,
      i_push_op.grp.coef
  );
  assign push_new = !chain_open_r || !push_groups;
  assign o_source_first = push_groups && push_source && (push_new || !chain_source_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      chain_open_r   <= 1'b0;
      chain_source_r <= 1'b0;
      chain_head_r   <= '0;
    end else if (i_push) begin
      chain_open_r   <= push_groups && i_push_op.chain;
      chain_source_r <= push_source || (!push_new && chain_source_r);
      if (push_new) begin
        chain_head_r <= tail_r;
      end
    end
  end

  // Flags of the unit that starts at each entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_source_r  <= '0;
      unit_decided_r <= '0;
    end else if (i_push) begin
      if (push_new) begin
        unit_source_r[tail_r]  <= push_source;
        unit_decided_r[tail_r] <= push_source || !(push_groups && i_push_op.chain);
      end else begin
        if (push_source) begin
          unit_source_r[chain_head_r] <= 1'b1;
        end
        if (push_source || !i_push_op.chain) begin
          unit_decided_r[chain_head_r] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Sequencer state
  // ==========================================================================

  logic [BEATS_W-1:0] beat_r;
  logic [ QPTR_W-1:0] group_r;
  logic               src_done_r;
  logic               trailer_r;
  logic [ QPTR_W-1:0] chain_last_r;
  logic [ DATA_W-1:0] fetch_hold_r;
  logic               fetch_bad_r;
  logic [       31:0] copy_crc_r;

  logic [BEATS_W-1:0] beat_nxt;
  logic [ QPTR_W-1:0] group_nxt;
  logic               src_done_nxt;
  logic               trailer_nxt;
  logic [ QPTR_W-1:0] chain_last_nxt;

  // only the fields that each kind needs are used
  /* verilator lint_off UNUSEDSIGNAL */
  xop_t               head_op;
  xop_t               group_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               group_present;
  logic               head_source;
  logic               head_decided;
  logic               rsp_bad;
  logic [       31:0] copy_crc_step;
  logic [BEATS_W-1:0] copy_pos;
  logic [BEATS_W-1:0] copy_total;
  logic [BEATS_W-1:0] copy_remaining;
  logic               copy_first;
  logic               copy_last;

  assign head_op       = queue_r[head_r];
  assign group_op      = queue_r[head_r+group_r];
  assign group_present = count_r > (QPTR_W + 1)'(group_r);
  assign head_source   = unit_source_r[head_r];
  assign head_decided  = unit_decided_r[head_r];
  assign rsp_bad       = i_rd_rsp.bus_error || i_rd_rsp.ecc_error;

  pen_xeng_crc128 u_copy_crc (
      .i_crc (beat_r == 0 ? CRC_PRESET : copy_crc_r),
      .i_data(i_rd_rsp.data),
      .o_crc (copy_crc_step)
  );

  // COPY bursts of up to 64 beats from the start of the target
  assign copy_total = head_op.beats + BEATS_W'(i_trailers);
  assign copy_pos = trailer_r ? head_op.beats : beat_r;
  assign copy_remaining = copy_total - copy_pos;
  assign copy_first = copy_pos[BURST_W-1:0] == 0;
  assign copy_last = copy_pos[BURST_W-1:0] == BURST_W'(WR_BURST_MAX - 1) || copy_remaining == 1;

  // ==========================================================================
  // Step issue (E0)
  // ==========================================================================

  typedef enum logic [1:0] {
    SRC_BEAT,  // data carried with the step
    SRC_BANK,  // read from the source bank in this step
    SRC_HOLD   // source bank word captured by an earlier step
  } src_e;

  typedef struct packed {
    logic                         valid;
    src_e                         src;
    logic [BANK_W-1:0]            src_bank;
    logic [SLOT_W-1:0]            src_slot;
    logic                         src_slot_used;
    logic [DATA_W-1:0]            data;
    logic                         bad;
    logic [LANES-1:0]             target;
    logic [LANES-1:0]             target_load;
    logic [LANES-1:0][SLOT_W-1:0] target_slot;
    logic                         gather;
    logic                         gather_first;
    logic                         gather_last;
    wr_req_t                      gather_cmd;
    logic                         test;
    logic                         test_first;
    logic                         test_last;
    logic [BEAT_W-1:0]            test_beat;
    logic [IDX_W-1:0]             test_check;
    logic [STRIPE_W-1:0]          test_stripe;
  } step_t;

  step_t                          step;
  logic                           step_fire;
  logic                           pop_rsp;
  logic  [ LANES-1:0]             bank_read;
  logic  [ LANES-1:0]             bank_update;
  logic  [ LANES-1:0]             bank_load;
  logic  [ LANES-1:0][  GF_W-1:0] bank_coef;
  logic  [ LANES-1:0][WORD_W-1:0] bank_word;
  logic  [ LANES-1:0]             group_banks;
  logic  [BANK_W-1:0]             head_src_bank;
  logic                           end_of_beat;
  logic                           end_of_unit;
  logic                           discard;
  logic                           src_only;
  logic                           end_at_head;

  assign head_src_bank = head_op.src_slot[BANK_W-1:0];

  always_comb begin
    group_banks = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (group_op.grp.valid[lane]) begin
        group_banks[group_op.grp.slot[lane][BANK_W-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    step                  = '0;
    step.src              = SRC_BEAT;
    step.src_bank         = head_src_bank;
    step.src_slot         = head_op.src_slot;
    step.data             = i_rd_rsp.data;
    step.bad              = rsp_bad;
    pop_rsp               = 1'b0;
    step_fire             = 1'b0;
    beat_nxt              = beat_r;
    group_nxt             = group_r;
    src_done_nxt          = src_done_r;
    trailer_nxt           = trailer_r;
    chain_last_nxt        = chain_last_r;
    end_of_beat           = 1'b0;
    end_of_unit           = 1'b0;
    pop_count             = '0;
    discard               = 1'b0;
    src_only              = 1'b0;
    o_rd_rsp_ready        = 1'b0;
    o_crc_beat_valid      = 1'b0;
    o_gather_reserve_beat = 1'b0;
    o_gather_reserve_cmd  = 1'b0;

    if (i_error) begin
      // drain reads and drop the program up to END
      o_rd_rsp_ready = 1'b1;
      if (count_r != 0 && head_op.kind != XOP_END) begin
        discard      = 1'b1;
        pop_count    = 1;
        beat_nxt     = '0;
        group_nxt    = '0;
        src_done_nxt = 1'b0;
        trailer_nxt  = 1'b0;
      end
    end else if (count_r != 0) begin
      unique case (head_op.kind)
        XOP_FETCH: begin
          if (!head_source) begin
            // nothing was read for a chain of clears
            if (head_decided && group_present) begin
              step_fire = 1'b1;
              step.data = '0;
              step.bad  = 1'b0;
            end
          end else if (trailer_r) begin
            // trailer beat goes to the CRC check only
            o_rd_rsp_ready = i_crc_beat_ready;
            if (i_rd_rsp_valid && i_crc_beat_ready) begin
              pop_rsp          = 1'b1;
              o_crc_beat_valid = 1'b1;
              trailer_nxt      = 1'b0;
              beat_nxt         = '0;
              pop_count        = (QPTR_W + 1)'(chain_last_r) + 1'b1;
            end
          end else if (group_r == 0) begin
            o_rd_rsp_ready = !head_op.crc || i_crc_beat_ready;
            if (i_rd_rsp_valid && o_rd_rsp_ready) begin
              pop_rsp          = 1'b1;
              step_fire        = 1'b1;
              o_crc_beat_valid = head_op.crc;
            end
          end else if (group_present) begin
            step_fire = 1'b1;
            step.data = fetch_hold_r;
            step.bad  = fetch_bad_r;
          end
          if (step_fire) begin
            step.target = group_op.grp.valid;
            step.target_load = group_op.grp.load;
            step.target_slot = group_op.grp.slot;
            end_of_beat = !group_op.chain;
            end_of_unit      = end_of_beat && beat_r == head_op.beats - 1'b1 &&
                !(head_op.crc && head_op.last_stripe);
            if (end_of_beat && !end_of_unit && beat_r == head_op.beats - 1'b1) begin
              trailer_nxt    = 1'b1;
              chain_last_nxt = group_r;
            end
          end
        end

        XOP_SLOT: begin
          if (group_present && head_decided) begin
            step.target        = group_op.grp.valid;
            step.target_load   = group_op.grp.load;
            step.target_slot   = group_op.grp.slot;
            step.src_slot_used = 1'b1;
            step_fire          = 1'b1;
            if (!head_source) begin
              step.src           = SRC_BEAT;
              step.data          = '0;
              step.bad           = 1'b0;
              step.src_slot_used = 1'b0;
            end else if (group_r == 0 && !src_done_r) begin
              step.src     = SRC_BANK;
              src_done_nxt = 1'b1;
              if (group_banks[head_src_bank]) begin
                // source and a target share the bank, so read the source alone
                step.target = '0;
                src_only    = 1'b1;
              end
            end else begin
              step.src = SRC_HOLD;
            end
            end_of_beat = !src_only && !group_op.chain;
            end_of_unit = end_of_beat && beat_r == head_op.beats - 1'b1;
          end
        end

        XOP_STORE: begin
          if (i_gather_beat_room && (beat_r != 0 || i_gather_cmd_room)) begin
            step_fire             = 1'b1;
            step.src              = SRC_BANK;
            step.src_slot_used    = 1'b1;
            step.gather           = 1'b1;
            step.gather_first     = beat_r == 0;
            step.gather_last      = beat_r == head_op.beats - 1'b1;
            step.gather_cmd.addr  = head_op.addr;
            step.gather_cmd.beats = WBEATS_W'(head_op.beats);
            end_of_beat           = 1'b1;
            end_of_unit           = step.gather_last;
          end
        end

        XOP_COPY: begin
          if (i_gather_beat_room && (!copy_first || i_gather_cmd_room)) begin
            step.gather = 1'b1;
            step.gather_first = copy_first;
            step.gather_last = copy_last;
            step.gather_cmd.addr = head_op.dest + ADDR_W'({copy_pos, 4'b0000});
            step.gather_cmd.beats = copy_remaining > BEATS_W'(WR_BURST_MAX) ?
                WBEATS_W'(WR_BURST_MAX) : WBEATS_W'(copy_remaining);
            if (trailer_r) begin
              step_fire = 1'b1;
              step.data = {
                96'b0, copy_crc_r[7:0], copy_crc_r[15:8], copy_crc_r[23:16], copy_crc_r[31:24]
              };
              step.bad = 1'b0;
              trailer_nxt = 1'b0;
              end_of_unit = 1'b1;
            end else begin
              o_rd_rsp_ready = 1'b1;
              if (i_rd_rsp_valid) begin
                pop_rsp     = 1'b1;
                step_fire   = 1'b1;
                end_of_beat = 1'b1;
                if (beat_r == head_op.beats - 1'b1) begin
                  trailer_nxt = i_trailers;
                  end_of_unit = !i_trailers;
                end
              end
            end
          end
        end

        XOP_TEST: begin
          step_fire          = 1'b1;
          step.src           = SRC_BANK;
          step.src_slot_used = 1'b1;
          step.test          = 1'b1;
          step.test_first    = beat_r == 0;
          step.test_last     = beat_r == head_op.beats - 1'b1;
          step.test_beat     = beat_r[BEAT_W-1:0];
          step.test_check    = head_op.seg;
          step.test_stripe   = head_op.stripe;
          end_of_beat        = 1'b1;
          end_of_unit        = step.test_last;
        end

        XOP_BITMAP: begin
          if (i_gather_beat_room && i_gather_cmd_room) begin
            step_fire             = 1'b1;
            step.data             = head_op.imm;
            step.bad              = 1'b0;
            step.gather           = 1'b1;
            step.gather_first     = 1'b1;
            step.gather_last      = 1'b1;
            step.gather_cmd.addr  = head_op.addr;
            step.gather_cmd.beats = WBEATS_W'(1);
            end_of_unit           = 1'b1;
          end
        end

        default: begin
        end
      endcase

      step.valid = step_fire;

      // advance beat and group
      if (step_fire) begin
        if (end_of_unit) begin
          pop_count    = (QPTR_W + 1)'(group_r) + 1'b1;
          beat_nxt     = '0;
          group_nxt    = '0;
          src_done_nxt = 1'b0;
        end else if (end_of_beat) begin
          beat_nxt     = beat_r + 1'b1;
          group_nxt    = '0;
          src_done_nxt = 1'b0;
        end else if (!src_only) begin
          group_nxt = group_r + 1'b1;
        end
      end
      if (step_fire && step.gather) begin
        o_gather_reserve_beat = 1'b1;
        o_gather_reserve_cmd  = step.gather_first;
      end
    end
  end

  // Bank words come from the queue head alone, and only the enables wait
  // for the step to fire. This keeps the read response, and the reset that
  // gates its valid, off the RAM address and the bypass compare behind it.
  // A word matters only in a bank that the step reads or updates.
  logic source_word;

  assign source_word = (head_op.kind == XOP_STORE) || (head_op.kind == XOP_TEST)
                       || ((head_op.kind == XOP_SLOT) && head_source && (group_r == 0)
                           && !src_done_r);

  // bank ports of the step
  always_comb begin
    bank_read   = '0;
    bank_update = '0;
    bank_load   = '0;
    bank_coef   = '0;
    bank_word   = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (step.target[lane]) begin
        bank_update[step.target_slot[lane][BANK_W-1:0]] = 1'b1;
        bank_load[step.target_slot[lane][BANK_W-1:0]]   = step.target_load[lane];
        bank_read[step.target_slot[lane][BANK_W-1:0]]   = !step.target_load[lane];
        bank_coef[step.target_slot[lane][BANK_W-1:0]]   = group_op.grp.coef[lane];
      end
      if (group_op.grp.valid[lane]) begin
        bank_word[group_op.grp.slot[lane][BANK_W-1:0]] = {
          group_op.grp.slot[lane][SLOT_W-1:BANK_W], beat_r[BEAT_W-1:0]
        };
      end
    end
    if (step.valid && step.src == SRC_BANK) begin
      bank_read[head_src_bank] = 1'b1;
    end
    if (source_word) begin
      bank_word[head_src_bank] = {head_op.src_slot[SLOT_W-1:BANK_W], beat_r[BEAT_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_r       <= '0;
      group_r      <= '0;
      src_done_r   <= 1'b0;
      trailer_r    <= 1'b0;
      chain_last_r <= '0;
    end else begin
      beat_r       <= beat_nxt;
      group_r      <= group_nxt;
      src_done_r   <= src_done_nxt;
      trailer_r    <= trailer_nxt;
      chain_last_r <= chain_last_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop_rsp) begin
      fetch_hold_r <= i_rd_rsp.data;
      fetch_bad_r  <= rsp_bad;
    end
    if (pop_rsp && head_op.kind == XOP_COPY) begin
      copy_crc_r <= copy_crc_step;
    end
  end

  // ==========================================================================
  // Step pipeline E1, E2
  // ==========================================================================

  step_t e1_r;
  step_t e2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_r.valid <= 1'b0;
      e2_r.valid <= 1'b0;
    end else begin
      e1_r.valid <= step.valid;
      e2_r.valid <= e1_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    e1_r[$bits(step_t)-2:0] <= step[$bits(step_t)-2:0];
    e2_r[$bits(step_t)-2:0] <= e1_r[$bits(step_t)-2:0];
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic [ LANES-1:0][DATA_W-1:0] lane_rd_data;
  logic [ LANES-1:0]             lane_rd_ce;
  logic [ LANES-1:0]             lane_rd_ue;
  logic [DATA_W-1:0]             src_data;
  logic                          src_bad;
  logic [DATA_W-1:0]             bank_hold_r;
  logic                          bank_hold_bad_r;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_lane
    pen_xeng_lane #(
        .WORDS(WORDS)
    ) u_lane (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_read    (bank_read[bank]),
        .i_update  (bank_update[bank]),
        .i_load    (bank_load[bank]),
        .i_coef    (bank_coef[bank]),
        .i_word    (bank_word[bank]),
        .o_rd_data (lane_rd_data[bank]),
        .o_rd_ce   (lane_rd_ce[bank]),
        .o_rd_ue   (lane_rd_ue[bank]),
        .i_src_data(src_data)
    );
  end

  // ==========================================================================
  // Source, poison and gather (E2)
  // ==========================================================================

  logic [SLOTS-1:0] poison_r;
  logic [SLOTS-1:0] poison_nxt;

  always_comb begin
    unique case (e2_r.src)
      SRC_BANK: begin
        src_data = lane_rd_data[e2_r.src_bank];
        src_bad  = lane_rd_ue[e2_r.src_bank];
      end
      SRC_HOLD: begin
        src_data = bank_hold_r;
        src_bad  = bank_hold_bad_r;
      end
      default: begin
        src_data = e2_r.data;
        src_bad  = e2_r.bad;
      end
    endcase
    if (e2_r.src_slot_used && poison_r[e2_r.src_slot]) begin
      src_bad = 1'b1;
    end
  end

  always_comb begin
    logic old_bad;
    poison_nxt = poison_r;
    for (int lane = 0; lane < LANES; lane++) begin
      old_bad = !e2_r.target_load[lane] && lane_rd_ue[e2_r.target_slot[lane][BANK_W-1:0]];
      if (e2_r.valid && e2_r.target[lane] && (src_bad || old_bad)) begin
        poison_nxt[e2_r.target_slot[lane]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      poison_r <= '0;
    end else begin
      poison_r <= poison_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e2_r.valid && e2_r.src == SRC_BANK) begin
      bank_hold_r     <= src_data;
      bank_hold_bad_r <= src_bad;
    end
  end

  // gather write registered at E3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gather_valid <= 1'b0;
    end else begin
      o_gather_valid <= e2_r.valid && e2_r.gather;
    end
  end

  always_ff @(posedge i_clk) begin
    o_gather_data  <= src_data;
    o_gather_bad   <= src_bad;
    o_gather_first <= e2_r.gather_first;
    o_gather_last  <= e2_r.gather_last;
    o_gather_cmd   <= e2_r.gather_cmd;
  end

  // ==========================================================================
  // TEST reduction (E2, E3)
  // ==========================================================================

  // Each word is cut to one bit a byte at E2, so that only 16 bits are
  // accumulated and the last OR of the TEST is left to E3.
  logic [  STRB_W-1:0] test_bytes;
  logic [  STRB_W-1:0] test_bytes_nxt;
  logic                test_bad_nxt;
  logic [  STRB_W-1:0] test_bytes_r;
  logic                test_bad_r;
  logic                test_done_r;
  logic [   IDX_W-1:0] test_check_r;
  logic [STRIPE_W-1:0] test_stripe_r;

  always_comb begin
    for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
      test_bytes[byte_index] = |src_data[8*byte_index+:8];
    end
    test_bytes_nxt = e2_r.test_first ? test_bytes : test_bytes_r | test_bytes;
    test_bad_nxt   = e2_r.test_first ? src_bad : test_bad_r || src_bad;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_done_r <= 1'b0;
    end else begin
      test_done_r <= e2_r.valid && e2_r.test && e2_r.test_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e2_r.valid && e2_r.test) begin
      test_bytes_r <= test_bytes_nxt;
      test_bad_r   <= test_bad_nxt;
    end
    if (e2_r.valid && e2_r.test && e2_r.test_last) begin
      test_check_r  <= e2_r.test_check;
      test_stripe_r <= e2_r.test_stripe;
    end
  end

  assign o_test_valid = test_done_r;
  assign o_test_nonzero = |test_bytes_r;
  assign o_test_bad = test_bad_r;
  assign o_test_check = test_check_r;
  assign o_test_stripe = test_stripe_r;

  // ==========================================================================
  // First non-zero byte of a TEST (E3)
  // ==========================================================================

  // The word is registered before the search, because the E2 path already
  // holds the bank read, its correction and the source select. The search
  // then runs beside the last OR of the TEST, so the report keeps its cycle.
  logic              search_valid_r;
  logic              search_first_r;
  logic [BEAT_W-1:0] search_beat_r;
  logic [STRB_W-1:0] search_bytes_r;
  logic [DATA_W-1:0] search_word_r;
  logic              found_r;
  logic [ POS_W-1:0] found_pos_r;
  logic [  GF_W-1:0] found_value_r;

  logic [STRB_W-1:0] lowest_byte;
  logic [LANE_W-1:0] beat_lane;
  logic [  GF_W-1:0] beat_value;
  logic              earlier_found;
  logic              test_found;
  logic [ POS_W-1:0] test_pos;
  logic [  GF_W-1:0] test_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_valid_r <= 1'b0;
    end else begin
      search_valid_r <= e2_r.valid && e2_r.test;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e2_r.valid && e2_r.test) begin
      search_first_r <= e2_r.test_first;
      search_beat_r  <= e2_r.test_beat;
      search_bytes_r <= test_bytes;
      search_word_r  <= src_data;
    end
  end

  // lowest non-zero byte lane of the beat, one-hot, then encoded
  assign lowest_byte = search_bytes_r & (~search_bytes_r + 1'b1);

  always_comb begin
    beat_lane  = '0;
    beat_value = '0;
    for (int lane = 0; lane < STRB_W; lane++) begin
      if (lowest_byte[lane]) begin
        beat_lane  = beat_lane | LANE_W'(lane);
        beat_value = beat_value | search_word_r[8*lane+:8];
      end
    end
  end

  // an earlier beat of the same TEST wins
  assign earlier_found = !search_first_r && found_r;
  assign test_found    = earlier_found || search_bytes_r != '0;
  assign test_pos      = earlier_found ? found_pos_r : {search_beat_r, beat_lane};
  assign test_value    = earlier_found ? found_value_r : beat_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_r <= 1'b0;
    end else if (search_valid_r) begin
      found_r <= test_found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (search_valid_r) begin
      found_pos_r   <= test_pos;
      found_value_r <= test_value;
    end
  end

  assign o_test_first_byte = test_pos;
  assign o_test_first_value = test_value;

  // ==========================================================================
  // Status
  // ==========================================================================

  // A TEST result leaves E3 before the phase can end, so that its report
  // comes at least one cycle ahead of done
  assign end_at_head = count_r != 0 && head_op.kind == XOP_END;
  assign o_at_end = end_at_head && !e1_r.valid && !e2_r.valid && !o_gather_valid && !test_done_r;

  always_comb begin
    o_ecc_ce = '0;
    o_ecc_ue = '0;
    for (int bank = 0; bank < LANES; bank++) begin
      o_ecc_ce = o_ecc_ce + 3'(lane_rd_ce[bank]);
      o_ecc_ue = o_ecc_ue + 3'(lane_rd_ue[bank]);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Words of the banks in use, as the step itself names them
  logic [LANES-1:0][WORD_W-1:0] step_word;

  always_comb begin
    step_word = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (step.target[lane]) begin
        step_word[step.target_slot[lane][BANK_W-1:0]] = {
          step.target_slot[lane][SLOT_W-1:BANK_W], beat_r[BEAT_W-1:0]
        };
      end
    end
    if (step.valid && step.src == SRC_BANK) begin
      step_word[head_src_bank] = {head_op.src_slot[SLOT_W-1:BANK_W], beat_r[BEAT_W-1:0]};
    end
  end

  for (genvar bank = 0; bank < LANES; bank++) begin : g_word_checks
    a_bank_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bank_read[bank] || bank_update[bank]) |-> bank_word[bank] == step_word[bank]);
  end

  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push |-> o_room);

  a_pop_within_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) pop_count <= count_r);

  a_rsp_pop_is_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_rsp |-> i_rd_rsp_valid && o_rd_rsp_ready);

  a_one_read_a_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step.valid && step.src == SRC_BANK |-> (bank_update[head_src_bank] == 1'b0));

  a_group_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step.valid && step.target != '0 |-> $countones(
      bank_update
  ) == $countones(
      step.target
  ));

  a_slot_beats_in_stripe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step.valid && head_op.kind inside {XOP_SLOT, XOP_STORE, XOP_TEST} |->
        head_op.beats <= BEATS_W'(STRIPE_BEATS));

  a_step_from_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e1_r.valid |-> $past(
      count_r != 0 && !i_error
  ));

  a_source_implies_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r != 0 && head_source |-> head_decided);

  a_clear_reads_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step.valid && head_op.kind inside {XOP_FETCH, XOP_SLOT} && !head_source |->
        !pop_rsp && step.src == SRC_BEAT && !step.src_slot_used && bank_read == '0);

  a_discard_only_on_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard |-> i_error);

  // TEST: one source word a cycle, nothing written, results in program order
  a_test_beat_every_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_error && count_r != 0 && head_op.kind == XOP_TEST |-> step.valid && step.test);

  a_test_reads_source_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step.valid && step.test |-> step.src == SRC_BANK && step.target == '0 && !step.gather &&
        bank_update == '0 && $countones(
      bank_read
  ) == 1);

  a_test_has_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r != 0 && head_op.kind == XOP_TEST |-> head_op.beats != 0);

  // first non-zero byte: searched with the last word, agrees with the OR
  a_search_with_last_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_done_r |-> search_valid_r);

  a_search_beats_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    search_valid_r && !search_first_r |-> search_beat_r == BEAT_W'($past(
      search_beat_r
  ) + 1'b1) && $past(
      search_valid_r
  ));

  a_first_byte_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_done_r |-> test_found == o_test_nonzero && (!test_found || test_value != '0));

  a_first_byte_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    search_valid_r && !earlier_found && test_found |->
        (search_bytes_r & ((STRB_W'(1) << beat_lane) - 1'b1)) == '0 && search_bytes_r[beat_lane]);

  a_test_words_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step.valid && step.test && !step.test_first |-> e1_r.valid && e1_r.test && !e1_r.test_last);

endmodule
