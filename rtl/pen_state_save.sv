// ============================================================================
// pen_state_save.sv : state image build and write
// ============================================================================

module pen_state_save
  import pen_pkg::*;
  import pen_state_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the addresses, flags and shape of the job are read
    input  job_t                          i_job,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [IDENT_W-1:0] i_identity,
    input  logic                          i_start,
    input  logic                          i_clear,
    input  logic                          i_abort,
    input  state_save_cmd_t               i_save_cmd,
    input  logic                          i_rs_solved,
    // verilator lint_off UNUSEDSIGNAL
    // Kind, generation and free columns of the image loaded last
    input  state_info_t                   i_info,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          o_busy,
    output logic                          o_done,
    output state_res_t                    o_res,

    // Image CRC register of pen_state
    output logic              o_crc_init,
    output logic              o_crc_step,
    output logic [DATA_W-1:0] o_crc_data,
    input  logic [ CRC_W-1:0] i_crc,
    input  logic              i_crc_ready,

    // Write port of pen_axi
    output logic     o_wr_req_valid,
    output wr_req_t  o_wr_req,
    input  logic     i_wr_req_ready,
    output logic     o_wr_beat_valid,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_beat_ready,
    input  logic     i_wr_rsp_valid,
    input  wr_rsp_t  i_wr_rsp,

    // Variable state of pen_peel
    output logic                o_var_req_valid,
    output logic    [IDX_W-1:0] o_var_req,
    input  logic                i_var_req_ready,
    input  logic                i_var_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The ordinal of an open variable is below 4,096, the vector RAM depth
    input  vstate_t             i_var_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                i_var_rsp_ecc,

    // Coefficient vectors of pen_inact
    output logic                  o_vr_valid,
    output logic     [IORD_W-1:0] o_vr_ordinal,
    input  logic                  i_vr_ready,
    input  logic                  i_vr_rsp_valid,
    input  gf2_vec_t              i_vr_rsp,
    input  logic                  i_vr_rsp_ecc,

    // Reduction and free columns of pen_dense
    output logic     o_red_valid,
    output gf2_vec_t o_red_vec,
    input  logic     i_red_ready,
    input  logic     i_red_rsp_valid,
    input  gf2_vec_t i_red_rsp,
    input  logic     i_red_touched,
    input  gf2_vec_t i_free
);

  localparam int unsigned VAR_READS = 4;
  localparam int unsigned VAR_OUT_W = $clog2(VAR_READS + 1);
  localparam int unsigned OPEN_DEPTH = 4;
  localparam int unsigned VEC_DEPTH = 4;
  localparam int unsigned PEND_DEPTH = 8;
  localparam int unsigned BUF_DEPTH = 16;
  localparam int unsigned BUF_FREE_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 2);
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned OPEN_BITS = $bits(open_var_t);
  localparam int unsigned PART_W = 16;
  localparam int unsigned PARTS = DATA_W / PART_W;
  localparam int unsigned PART_CNT_W = $clog2(PART_W + 1);
  localparam int unsigned BEAT_SHIFT = $clog2(STRB_W);
  localparam int unsigned HCNT_W = $clog2(STATE_HDR_BEATS + 1);
  localparam logic [ADDR_W-1:0] BODY_OFFSET = ADDR_W'(STATE_HDR_BEATS * STRB_W);
  localparam int unsigned STEP_W = WBEATS_W + BEAT_SHIFT;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  sv_state_e                                                   state_r;
  sv_state_e                                                   state_nxt;
  walk_e                                                       walk_r;
  logic                                                        finish;
  logic                                                        stop;
  logic                                                        stopped;
  logic                                                        stop_r;
  logic                                                        body_addr_r;
  logic         [                     IDX_W:0]                 n_r;
  logic         [                     IDX_W:0]                 last_r;
  logic         [                     IDX_W:0]                 k_r;
  logic                                                        restore_r;
  logic                                                        bus_error_r;
  logic                                                        ecc_error_r;
  logic                                                        done_r;

  // job fields held for the save
  state_kind_e                                                 kind_r;
  logic                                                        elim_r;
  logic                                                        elim_src_r;
  logic                                                        clear_r;
  logic                                                        clear_abort;
  logic                                                        begin_op;
  logic         [                   GEN_W-1:0]                 generation_next;
  logic                                                        rs_all_r;
  logic         [                   CNT_W-1:0]                 erased_r;
  logic         [                 INACT_W-1:0]                 inact_r;
  logic         [                   GEN_W-1:0]                 generation_r;

  // variable state walks
  logic         [                     IDX_W:0]                 idx_r;
  logic         [                     IDX_W:0]                 rsp_idx_r;
  logic         [               VAR_OUT_W-1:0]                 var_out_r;
  logic                                                        var_take;
  logic                                                        var_rsp_take;
  logic                                                        var_issue_ok;
  logic                                                        var_held_r;
  logic                                                        vr_held_r;
  logic                                                        red_held_r;
  logic                                                        walk_reads_done;
  logic                                                        determined;
  logic                                                        written;
  logic                                                        invalid_bit;
  logic                                                        open_bit;
  logic         [                   CNT_W-1:0]                 invalid_cnt_r;
  logic         [                   CNT_W-1:0]                 open_cnt_r;

  // bitmap beat assembly
  logic         [                  DATA_W-1:0]                 asm_r;
  logic                                                        asm_full_r;
  logic                                                        asm_push;

  // body
  logic                                                        free_pending_r;
  logic                                                        free_push;
  gf2_vec_t                                                    free_vec;
  gf2_vec_t                                                    free_vec_r;
  logic                                                        body_start;
  logic         [                   PARTS-1:0][    PART_W-1:0] free_parts;
  logic         [                   PARTS-1:0][PART_CNT_W-1:0] free_part_r;
  logic         [                 INACT_W-1:0]                 free_count;
  logic         [                 INACT_W-1:0]                 free_count_r;
  logic         [                  BODY_W-1:0]                 body_cnt_r;
  open_var_t                                                   open_in;
  logic                                                        open_push;
  logic                                                        open_valid;
  open_var_t                                                   open_head;
  logic                                                        open_empty;
  logic         [    $clog2(OPEN_DEPTH+1)-1:0]                 open_free;
  logic                                                        vr_take;
  logic         [                         2:0]                 vr_out_r;
  logic                                                        vr_rsp_take;
  logic                                                        vec_push;
  logic                                                        vec_valid;
  gf2_vec_t                                                    vec_head;
  logic         [     $clog2(VEC_DEPTH+1)-1:0]                 vec_free;
  logic                                                        red_take;
  logic         [                         1:0]                 red_out_r;
  logic                                                        red_rsp_take;
  open_var_t                                                   pend_head;
  logic                                                        pend_valid;
  logic                                                        pend_empty;
  logic                                                        pend_full;
  state_slot_t                                                 entry_slot;
  state_entry_t                                                entry_new;
  logic                                                        body_inputs_done;

  // groups of four open variables
  logic         [           GROUP_ENTRIES-1:0][          31:0] group_entry_r;
  gf2_vec_t     [           GROUP_ENTRIES-1:0]                 group_vec_r;
  logic         [                 GROUP_W-1:0]                 fill_r;
  logic                                                        emit_active_r;
  logic         [                 GROUP_W-1:0]                 emit_pos_r;
  logic         [                 GROUP_W-2:0]                 emit_vec_index;
  logic                                                        emit_start;
  logic                                                        emit_push;
  logic         [                  DATA_W-1:0]                 emit_data;

  // header and generation word
  state_hdr_t                                                  hdr;
  logic         [         STATE_HDR_BEATS-1:0][    DATA_W-1:0] hdr_beats;
  logic         [                  HCNT_W-1:0]                 hcnt_r;
  logic         [                  DATA_W-1:0]                 hdr_beat_r;
  logic         [              HDR_BEAT_W-1:0]                 hpush_r;
  logic                                                        hpush_done_r;
  logic                                                        hdr_push;
  logic         [                  DATA_W-1:0]                 hdr_push_data;
  logic                                                        gen_pushed_r;
  logic                                                        gen_push;
  gen_word_t                                                   gen_word;

  // write buffer and commands
  logic                                                        buf_push;
  logic                                                        walk_push;
  logic                                                        vr_want;
  logic                                                        red_want;
  logic         [                  DATA_W-1:0]                 walk_data;
  logic         [                  DATA_W-1:0]                 buf_data;
  logic                                                        buf_pop;
  logic         [                  DATA_W-1:0]                 buf_head;
  logic                                                        buf_valid;
  logic                                                        buf_flush;
  logic                                                        push_valid_r;
  logic         [                  DATA_W-1:0]                 push_data_r;
  logic                                                        out_valid_r;
  logic         [                  DATA_W-1:0]                 out_data_r;
  logic                                                        beat_take;
  logic         [                WBEATS_W-1:0]                 cmd_beats;
  logic         [              BUF_FREE_W-1:0]                 buf_free;
  logic         [               BUF_CNT_W-1:0]                 buf_count;
  logic                                                        buf_room;
  logic                                                        produced;
  logic                                                        cmd_valid_r;
  logic         [                WBEATS_W-1:0]                 cmd_beats_r;
  logic         [                  ADDR_W-1:0]                 cmd_addr_r;
  logic                                                        advance_r;
  logic         [                  STEP_W-1:0]                 step_r;
  logic                                                        cmd_present;
  logic                                                        cmd_take;
  logic         [               BUF_CNT_W-1:0]                 owed_r;
  logic         [$clog2(WR_OUTSTANDING+2)-1:0]                 rsp_out_r;
  logic                                                        writes_clear;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // An uncorrectable word or a write error stops the save. Reads in flight
  // return, a presented command and its beats complete, and nothing more is
  // built or presented.
  assign var_rsp_take = i_var_rsp_valid && (var_out_r != '0);
  assign vr_rsp_take = i_vr_rsp_valid && (vr_out_r != '0);
  assign red_rsp_take = i_red_rsp_valid && (red_out_r != '0);
  assign begin_op = (i_start || i_clear) && (state_r == SV_IDLE);
  assign clear_abort = clear_r && i_abort && (state_r == SV_GEN);
  assign stop         = !stop_r && (state_r != SV_IDLE) &&
                        ((var_rsp_take && i_var_rsp_ecc) || (vr_rsp_take && i_vr_rsp_ecc) ||
                         (i_wr_rsp_valid && i_wr_rsp.bus_error));
  assign stopped = stop || stop_r;

  assign writes_clear = (buf_count == '0) && !push_valid_r && !cmd_valid_r && (owed_r == '0) &&
                        (rsp_out_r == '0);
  assign walk_reads_done = (rsp_idx_r == n_r);
  assign body_inputs_done = walk_reads_done && open_empty && pend_empty;

  always_comb begin
    state_nxt = state_r;
    finish    = 1'b0;
    unique case (state_r)
      SV_IDLE: begin
        if (i_start) begin
          state_nxt = SV_WALK;
        end else if (i_clear) begin
          state_nxt = SV_GEN;
        end
      end
      SV_WALK: begin
        if ((walk_r == WK_BODY || (walk_r == WK_OPEN && !elim_r)) && walk_reads_done
            && !asm_full_r && body_inputs_done && (fill_r == '0) && !emit_active_r
            && !free_pending_r) begin
          state_nxt = SV_FLUSH;
        end
      end
      SV_FLUSH: begin
        if (writes_clear) begin
          state_nxt = SV_HCRC;
        end
      end
      SV_HCRC: begin
        if (hcnt_r == HCNT_W'(STATE_HDR_BEATS)) begin
          state_nxt = SV_HEADER;
        end
      end
      SV_HEADER: begin
        if (hpush_done_r && writes_clear) begin
          state_nxt = SV_GEN;
        end
      end
      SV_GEN: begin
        // An abort ends a clear at once while its command is not presented
        if ((gen_pushed_r && writes_clear) ||
            (clear_abort && !cmd_valid_r && (owed_r == '0) && (rsp_out_r == '0))) begin
          state_nxt = SV_IDLE;
          finish    = 1'b1;
        end
      end
      SV_STOP: begin
        if ((var_out_r == '0) && (vr_out_r == '0) && (red_out_r == '0) && !cmd_valid_r
            && (owed_r == '0) && (rsp_out_r == '0) && !var_held_r && !vr_held_r && !red_held_r) begin
          state_nxt = SV_IDLE;
          finish    = 1'b1;
        end
      end
      default: state_nxt = SV_IDLE;
    endcase
    if (stop) begin
      state_nxt = SV_STOP;
      finish    = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= SV_IDLE;
      stop_r      <= 1'b0;
      done_r      <= 1'b0;
      bus_error_r <= 1'b0;
      ecc_error_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= finish;
      if (begin_op) begin
        stop_r      <= 1'b0;
        bus_error_r <= 1'b0;
        ecc_error_r <= 1'b0;
      end else if (stop) begin
        stop_r      <= 1'b1;
        bus_error_r <= !(var_rsp_take && i_var_rsp_ecc) && !(vr_rsp_take && i_vr_rsp_ecc);
        ecc_error_r <= (var_rsp_take && i_var_rsp_ecc) || (vr_rsp_take && i_vr_rsp_ecc);
      end
    end
  end

  // Job fields of the image, held from the start. The generation follows
  // that of state-in and skips 0, which marks a cleared word.
  assign generation_next = i_info.generation + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b0;
    end else if (begin_op) begin
      clear_r <= i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && (state_r == SV_IDLE)) begin
      kind_r     <= i_save_cmd.kind;
      elim_r     <= (i_save_cmd.kind == STATE_ELIM);
      elim_src_r <= (i_save_cmd.source == STATE_ELIM);
      erased_r   <= i_save_cmd.erased;
      inact_r    <= i_save_cmd.inactivations;
      if ((i_save_cmd.source == STATE_NONE) || (generation_next == GEN_NONE)) begin
        generation_r <= GEN_W'(1);
      end else begin
        generation_r <= generation_next;
      end
      // The erased segments of an RS job are determined together, exactly
      // when the inversion of the last attempt found every pivot. The erased
      // count says nothing about a table that is not MDS.
      rs_all_r  <= (i_job.kind == KIND_RS) && i_rs_solved;
      n_r       <= (IDX_W + 1)'(i_job.n);
      last_r    <= (IDX_W + 1)'(i_job.n - 1'b1);
      k_r       <= (IDX_W + 1)'(i_job.k);
      restore_r <= i_job.flags.restore_parity;
    end
  end

  // ==========================================================================
  // Variable state walks
  // ==========================================================================

  // A bitmap walk reads no further than the beat being assembled, so a
  // response never finds the assembly register full
  always_comb begin
    var_issue_ok = (state_r == SV_WALK) && !stop_r && (idx_r < n_r) &&
                   (var_out_r < VAR_OUT_W'(VAR_READS));
    if (walk_r == WK_BODY) begin
      var_issue_ok = var_issue_ok && (VAR_OUT_W'(var_out_r) < VAR_OUT_W'(open_free));
    end else begin
      var_issue_ok = var_issue_ok && !asm_full_r &&
                     (idx_r[IDX_W:BITMAP_BEAT_W] == rsp_idx_r[IDX_W:BITMAP_BEAT_W]);
    end
    if (var_held_r) begin
      var_issue_ok = 1'b1;
    end
  end

  // A read or reduction offered before a stop stays on offer until it is
  // taken. Its answer is counted and dropped, and SV_STOP waits for it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      var_held_r <= 1'b0;
      vr_held_r  <= 1'b0;
      red_held_r <= 1'b0;
    end else begin
      var_held_r <= var_issue_ok && !i_var_req_ready;
      vr_held_r  <= vr_want && !i_vr_ready;
      red_held_r <= red_want && !i_red_ready;
    end
  end

  // The handshakes inside the unit use the valids before their reset gate,
  // because every register they steer is reset in the same cycle
  assign o_var_req_valid = var_issue_ok && i_rst_n;
  assign o_var_req       = idx_r[IDX_W-1:0];
  assign var_take        = var_issue_ok && i_var_req_ready;

  assign determined      = i_var_rsp.resolved || rs_all_r;
  assign written         = determined && ((rsp_idx_r < k_r) || restore_r);
  assign invalid_bit     = i_var_rsp.erased && !written;
  assign open_bit        = i_var_rsp.erased && !determined;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r    <= WK_INVALID;
      var_out_r <= '0;
    end else begin
      var_out_r <= var_out_r + VAR_OUT_W'(var_take) - VAR_OUT_W'(var_rsp_take);
      if (i_start && (state_r == SV_IDLE)) begin
        walk_r <= WK_INVALID;
      end else if ((state_r == SV_WALK) && walk_reads_done && !asm_full_r && !stopped) begin
        if (walk_r == WK_INVALID) begin
          walk_r <= WK_OPEN;
        end else if ((walk_r == WK_OPEN) && elim_r) begin
          walk_r <= WK_BODY;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((i_start && (state_r == SV_IDLE)) ||
        ((state_r == SV_WALK) && walk_reads_done && !asm_full_r && (walk_r != WK_BODY))) begin
      idx_r     <= '0;
      rsp_idx_r <= '0;
    end else begin
      if (var_take) begin
        idx_r <= idx_r + 1'b1;
      end
      if (var_rsp_take) begin
        rsp_idx_r <= rsp_idx_r + 1'b1;
      end
    end
    if (i_start && (state_r == SV_IDLE)) begin
      invalid_cnt_r <= '0;
      open_cnt_r    <= '0;
    end else if (var_rsp_take && (walk_r == WK_INVALID)) begin
      invalid_cnt_r <= invalid_cnt_r + CNT_W'(invalid_bit);
      open_cnt_r    <= open_cnt_r + CNT_W'(open_bit);
    end
  end

  // Bitmap beats, bits at n and above zero. A stop can leave a beat
  // assembled and responses in flight can add to it, so every operation
  // start clears the assembly, or a clear would push that beat.
  assign asm_push = asm_full_r && (walk_r != WK_BODY) && buf_room && !stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asm_full_r <= 1'b0;
    end else if (begin_op || asm_push) begin
      asm_full_r <= 1'b0;
    end else if (var_rsp_take && (walk_r != WK_BODY) &&
                 ((rsp_idx_r[BITMAP_BEAT_W-1:0] == '1) ||
                  (rsp_idx_r == last_r))) begin
      asm_full_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (begin_op || asm_push) begin
      asm_r <= '0;
    end else if (var_rsp_take && (walk_r != WK_BODY)) begin
      asm_r[rsp_idx_r[BITMAP_BEAT_W-1:0]] <= (walk_r == WK_INVALID) ? invalid_bit : open_bit;
    end
  end

  // ==========================================================================
  // Body: open variables, their vectors and reductions
  // ==========================================================================

  always_comb begin
    open_in.index         = rsp_idx_r[IDX_W-1:0];
    open_in.free_inactive = i_var_rsp.inactive && i_var_rsp.zero_vec;
    open_in.ordinal       = i_var_rsp.ordinal[IORD_W-1:0];
    open_in.slot          = state_slot_t'(i_var_rsp.rec_index);
  end

  // The three queues of the body are flushed from the cycle after a stop, so
  // that no response steers their wide registers. What enters them in the
  // stop cycle is flushed with the rest. The open and vector queues keep
  // their heads while a request made from them is still on offer.
  assign open_push = var_rsp_take && (walk_r == WK_BODY) && open_bit && !stop_r;

  pen_fifo #(
      .WIDTH(OPEN_BITS),
      .DEPTH(OPEN_DEPTH)
  ) u_open (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(stop_r && !vr_held_r),
      .i_push (open_push),
      .i_data (open_in),
      .i_pop  (vr_take),
      .o_valid(open_valid),
      .o_data (open_head),
      .o_empty(open_empty),
      .o_full (),
      .o_free (open_free)
  );

  // Vector reads, with room held for every response
  assign vr_want      = vr_held_r || (open_valid && !stop_r && !pend_full &&
                        (32'(vr_out_r) + VEC_DEPTH - 32'(vec_free) < VEC_DEPTH));
  assign o_vr_valid = vr_want && i_rst_n;
  assign o_vr_ordinal = open_head.ordinal;
  assign vr_take = vr_want && i_vr_ready;
  assign vec_push = vr_rsp_take && !stop_r;

  pen_fifo #(
      .WIDTH(OPEN_BITS),
      .DEPTH(PEND_DEPTH)
  ) u_pend (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(stop_r),
      .i_push (vr_take),
      .i_data (open_head),
      .i_pop  (red_rsp_take && !stop_r),
      .o_valid(pend_valid),
      .o_data (pend_head),
      .o_empty(pend_empty),
      .o_full (pend_full),
      .o_free ()
  );

  pen_fifo #(
      .WIDTH(INACT_MAX),
      .DEPTH(VEC_DEPTH)
  ) u_vec (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(stop_r && !red_held_r),
      .i_push (vec_push),
      .i_data (i_vr_rsp),
      .i_pop  (red_take),
      .o_valid(vec_valid),
      .o_data (vec_head),
      .o_empty(),
      .o_full (),
      .o_free (vec_free)
  );

  // Reductions, with room held in the group for every result
  assign o_red_valid = red_want && i_rst_n;
  assign red_want    = red_held_r || (vec_valid && !stop_r && !emit_active_r &&
                       ((GROUP_W + 1)'(red_out_r) + (GROUP_W + 1)'(fill_r) <
                        (GROUP_W + 1)'(GROUP_ENTRIES)));
  assign o_red_vec = vec_head;
  assign red_take = red_want && i_red_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vr_out_r  <= '0;
      red_out_r <= '0;
    end else begin
      vr_out_r  <= vr_out_r + 3'(vr_take) - 3'(vr_rsp_take);
      red_out_r <= red_out_r + 2'(red_take) - 2'(red_rsp_take);
    end
  end

  // A RESUME keeps the slot pair of the image and moves to the other slot
  // when a new pivot changed the partial value
  always_comb begin
    if (elim_src_r) begin
      entry_slot = pend_head.slot;
      if (i_red_touched) begin
        entry_slot.slot = (pend_head.slot.slot == QSLOT_A) ? QSLOT_B : QSLOT_A;
      end
    end else begin
      entry_slot.slot    = pend_head.free_inactive ? QSLOT_NONE : QSLOT_A;
      entry_slot.ordinal = pend_head.ordinal;
    end
    entry_new.reserved = '0;
    entry_new.slot     = entry_slot;
    entry_new.index    = pend_head.index;
  end

  // ==========================================================================
  // Groups: an entry beat and then the vectors of its variables
  // ==========================================================================

  assign emit_start = !emit_active_r && !stop_r && (fill_r != '0) && (red_out_r == '0) &&
                      !free_pending_r &&
                      ((fill_r == GROUP_W'(GROUP_ENTRIES)) || body_inputs_done);

  // Reductions that return after a stop still fill the group, which the
  // next operation start empties
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r        <= '0;
      emit_active_r <= 1'b0;
      emit_pos_r    <= '0;
    end else if (begin_op || stop) begin
      fill_r        <= '0;
      emit_active_r <= 1'b0;
      emit_pos_r    <= '0;
    end else begin
      if (red_rsp_take) begin
        fill_r <= fill_r + 1'b1;
      end
      if (emit_start) begin
        emit_active_r <= 1'b1;
        emit_pos_r    <= '0;
      end else if (emit_push) begin
        if (emit_pos_r == fill_r) begin
          emit_active_r <= 1'b0;
          fill_r        <= '0;
        end else begin
          emit_pos_r <= emit_pos_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (red_rsp_take) begin
      group_entry_r[fill_r[GROUP_W-2:0]] <= entry_new;
      group_vec_r[fill_r[GROUP_W-2:0]]   <= i_red_rsp;
    end
  end

  assign emit_vec_index = emit_pos_r[GROUP_W-2:0] - 1'b1;

  always_comb begin
    emit_data = '0;
    if (emit_pos_r == '0) begin
      for (int entry = 0; entry < GROUP_ENTRIES; entry++) begin
        if (GROUP_W'(entry) < fill_r) begin
          emit_data[32*entry+:32] = group_entry_r[entry];
        end
      end
    end else begin
      emit_data = group_vec_r[emit_vec_index];
    end
  end

  assign emit_push = emit_active_r && buf_room && !stop_r;

  // Free columns, first beat of the body. A RESUME keeps only the free
  // columns of its image, because pen_dense registers the old pivot columns
  // as columns without a pivot.
  assign free_vec = elim_src_r ? (i_free & i_info.free) : i_free;
  assign free_push = free_pending_r && buf_room && !stop_r;
  assign body_start = (state_r == SV_WALK) && (walk_r == WK_OPEN) && elim_r && walk_reads_done &&
                      !asm_full_r && !stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_pending_r <= 1'b0;
    end else if (i_start && (state_r == SV_IDLE)) begin
      free_pending_r <= 1'b0;
    end else if (body_start) begin
      free_pending_r <= 1'b1;
    end else if (free_push || stop) begin
      free_pending_r <= 1'b0;
    end
  end

  // The free vector is registered when the body walk starts and pushed from
  // the register. Its count is summed in two registered stages, and the
  // header is formed at least n cycles later.
  always_ff @(posedge i_clk) begin
    if (i_start && (state_r == SV_IDLE)) begin
      free_vec_r <= '0;
    end else if (body_start) begin
      free_vec_r <= free_vec;
    end
    for (int part = 0; part < PARTS; part++) begin
      free_part_r[part] <= PART_CNT_W'($countones(free_parts[part]));
    end
    free_count_r <= free_count;
  end

  assign free_parts = free_vec_r;

  always_comb begin
    free_count = '0;
    for (int part = 0; part < PARTS; part++) begin
      free_count = free_count + INACT_W'(free_part_r[part]);
    end
  end

  // ==========================================================================
  // Header and generation word
  // ==========================================================================

  always_comb begin
    hdr                = '0;
    hdr.magic          = STATE_MAGIC;
    hdr.version        = STATE_VERSION;
    hdr.kind           = kind_r;
    hdr.profile        = i_job.profile;
    hdr.trailers       = i_job.flags.trailers;
    hdr.restore_parity = i_job.flags.restore_parity;
    hdr.generation     = generation_r;
    hdr.identity       = i_identity;
    hdr.n              = 16'(i_job.n);
    hdr.k              = 16'(i_job.k);
    hdr.seg_size       = i_job.seg_size;
    hdr.stride         = i_job.stride;
    hdr.block_base     = i_job.block_base;
    hdr.scratch_base   = i_job.scratch_base;
    hdr.erased         = elim_r ? 16'(erased_r) : '0;
    hdr.open_count     = 16'(open_cnt_r);
    hdr.invalid_count  = 16'(invalid_cnt_r);
    hdr.inactivations  = elim_r ? inact_r : '0;
    hdr.free_columns   = free_count_r;
    hdr.body_beats     = body_cnt_r;
    hdr.crc            = (state_r == SV_HCRC) ? '0 : i_crc;
  end

  assign hdr_beats = hdr;

  // Each header beat is registered before its CRC step, so that the fields
  // taken from the job reach the CRC from a register
  always_ff @(posedge i_clk) begin
    if (state_r != SV_HCRC) begin
      hcnt_r <= '0;
    end else begin
      hcnt_r <= hcnt_r + 1'b1;
    end
    hdr_beat_r <= hdr_beats[hcnt_r[HDR_BEAT_W-1:0]];
  end


  assign hdr_push = (state_r == SV_HEADER) && !hpush_done_r && buf_room && !stop_r && i_crc_ready;
  assign hdr_push_data = hdr_beats[hpush_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hpush_r      <= '0;
      hpush_done_r <= 1'b0;
      gen_pushed_r <= 1'b0;
    end else if ((state_r == SV_HCRC) || begin_op) begin
      hpush_r      <= '0;
      hpush_done_r <= 1'b0;
      gen_pushed_r <= 1'b0;
    end else begin
      if (hdr_push) begin
        hpush_r <= hpush_r + 1'b1;
        if (hpush_r == HDR_BEAT_W'(STATE_HDR_BEATS - 1)) begin
          hpush_done_r <= 1'b1;
        end
      end
      if (gen_push) begin
        gen_pushed_r <= 1'b1;
      end
    end
  end

  always_comb begin
    gen_word = '0;
    if (!clear_r) begin
      gen_word.generation = generation_r;
      gen_word.crc        = i_crc;
    end
  end

  assign gen_push   = (state_r == SV_GEN) && !gen_pushed_r && buf_room && !stop_r && !clear_abort &&
                      i_crc_ready;

  // ==========================================================================
  // CRC steps
  // ==========================================================================

  // Bitmap and body beats enter the CRC as they enter the buffer. The header
  // beats pass it on their own before they are pushed with the CRC in place.
  assign o_crc_init = i_start && (state_r == SV_IDLE);
  assign o_crc_step = walk_push || ((state_r == SV_HCRC) && (hcnt_r != '0));
  assign o_crc_data = (state_r == SV_HCRC) ? hdr_beat_r : walk_data;

  // ==========================================================================
  // Write buffer and commands
  // ==========================================================================

  // Beats of step 1 are chosen by registers only, because they also feed the
  // CRC. The three sources are never pending at once.
  always_comb begin
    walk_data = emit_data;
    if (asm_full_r && (walk_r != WK_BODY)) begin
      walk_data = asm_r;
    end else if (free_pending_r) begin
      walk_data = free_vec_r;
    end
  end

  assign walk_push = asm_push || free_push || emit_push;
  assign buf_push  = walk_push || hdr_push || gen_push;

  // A built beat is registered before the buffer, and the head of the
  // buffer is registered before the port, so that neither the choice of
  // source nor the 16-entry read reaches wide logic or the port unregistered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r <= 1'b0;
    end else begin
      push_valid_r <= buf_push && !buf_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    push_data_r <= buf_data;
  end

  always_comb begin
    if (walk_push) begin
      buf_data = walk_data;
    end else if (hdr_push) begin
      buf_data = hdr_push_data;
    end else begin
      buf_data = gen_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && (state_r == SV_IDLE)) begin
      body_cnt_r <= '0;
    end else if (free_push || emit_push) begin
      body_cnt_r <= body_cnt_r + 1'b1;
    end
  end

  // The beats held are those in the buffer and in the port register. The
  // beat in the push register joins them in the next cycle. The buffer is
  // kept empty while the block is idle, so no response steers its flush.
  assign buf_flush = (state_r == SV_IDLE);
  assign buf_count = BUF_CNT_W'(BUF_DEPTH) - BUF_CNT_W'(buf_free) + BUF_CNT_W'(out_valid_r);
  assign buf_room  = (buf_free > BUF_FREE_W'(push_valid_r));
  assign beat_take = out_valid_r && (owed_r != '0) && i_wr_beat_ready;
  assign buf_pop   = buf_valid && (!out_valid_r || beat_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (buf_flush) begin
      out_valid_r <= 1'b0;
    end else if (buf_pop) begin
      out_valid_r <= 1'b1;
    end else if (beat_take) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_pop) begin
      out_data_r <= buf_head;
    end
  end

  pen_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(buf_flush),
      .i_push (push_valid_r),
      .i_data (push_data_r),
      .i_pop  (buf_pop),
      .o_valid(buf_valid),
      .o_data (buf_head),
      .o_empty(),
      .o_full (),
      .o_free (buf_free)
  );

  // A command is presented once all its beats are in the buffer, and only
  // after the beats of the one before have left, so its beats follow it
  // without a gap. The last burst of each step is presented once the step
  // has built all its beats.
  always_comb begin
    unique case (state_r)
      SV_FLUSH:  produced = 1'b1;
      SV_HEADER: produced = hpush_done_r;
      SV_GEN:    produced = gen_pushed_r;
      default:   produced = 1'b0;
    endcase
  end

  assign cmd_present = !cmd_valid_r && (owed_r == '0) && !stopped && !clear_abort &&
                       ((buf_count >= BUF_CNT_W'(BURST_BEATS)) ||
                        (produced && !push_valid_r && (buf_count != '0)));
  assign cmd_beats   = (buf_count >= BUF_CNT_W'(BURST_BEATS)) ? WBEATS_W'(BURST_BEATS) :
                       WBEATS_W'(buf_count);
  assign cmd_take = cmd_valid_r && i_wr_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
      owed_r      <= '0;
      rsp_out_r   <= '0;
    end else begin
      if (cmd_present) begin
        cmd_valid_r <= 1'b1;
      end else if (cmd_take) begin
        cmd_valid_r <= 1'b0;
      end
      if (cmd_take) begin
        owed_r <= BUF_CNT_W'(cmd_beats_r);
      end else if (beat_take) begin
        owed_r <= owed_r - 1'b1;
      end
      rsp_out_r <= rsp_out_r + $bits(rsp_out_r)'(cmd_take) - $bits(rsp_out_r)'(i_wr_rsp_valid);
    end
  end

  // The body address is summed in the cycle after the start, and the next
  // command address in the cycle after a command is taken, both from
  // registers. No command can be presented in either cycle, before the walks
  // have built beats or while the taken command still owes its beats. The
  // step of either sum is registered with its flag, so that the address
  // adder has one operand. The adder shared by both steps missed 12.5 ns
  // from the flags in the netlist of pen_top.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      body_addr_r <= 1'b0;
      advance_r   <= 1'b0;
    end else begin
      body_addr_r <= i_start && (state_r == SV_IDLE);
      advance_r   <= cmd_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && (state_r == SV_IDLE)) begin
      step_r <= STEP_W'(BODY_OFFSET);
    end else if (cmd_take) begin
      step_r <= STEP_W'({cmd_beats_r, BEAT_SHIFT'(0)});
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_present) begin
      cmd_beats_r <= cmd_beats;
    end
    if (i_start && (state_r == SV_IDLE)) begin
      cmd_addr_r <= i_job.state_out;
    end else if (state_r == SV_HCRC) begin
      cmd_addr_r <= i_job.state_out;
    end else if ((state_r == SV_GEN) && !gen_pushed_r) begin
      cmd_addr_r <= i_job.scratch_base;
    end else if (body_addr_r || advance_r) begin
      cmd_addr_r <= cmd_addr_r + ADDR_W'(step_r);
    end
  end

  assign o_wr_req_valid  = cmd_valid_r && i_rst_n;
  assign o_wr_req.addr   = cmd_addr_r;
  assign o_wr_req.beats  = cmd_beats_r;
  assign o_wr_beat_valid = out_valid_r && (owed_r != '0) && i_rst_n;
  assign o_wr_beat.data  = out_data_r;
  assign o_wr_beat.strb  = '1;
  assign o_wr_beat.last  = (owed_r == BUF_CNT_W'(1));

  // ==========================================================================
  // Result
  // ==========================================================================

  assign o_busy          = (state_r != SV_IDLE);
  assign o_done          = done_r;
  assign o_res.bad       = 1'b0;
  assign o_res.bus_error = bus_error_r;
  assign o_res.ecc_error = ecc_error_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_one_beat_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {asm_full_r && (walk_r != WK_BODY), free_pending_r, emit_active_r}
  ));

  a_no_command_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_addr_r || advance_r |-> !cmd_present);

  a_step_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    body_addr_r |-> ADDR_W'(step_r) == BODY_OFFSET);

  a_step_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    advance_r |-> step_r == {cmd_beats_r, BEAT_SHIFT'(0)});

  a_no_abort_in_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != SV_IDLE) && !clear_r |-> !i_abort);

  a_clear_one_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid && clear_r |-> (o_wr_req.beats == WBEATS_W'(1)) &&
                                  (o_wr_req.addr == i_job.scratch_base));

  a_clear_zero_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_beat_valid && clear_r |-> o_wr_beat.data == '0);

  a_cmd_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid |-> (owed_r == '0) && (buf_count >= BUF_CNT_W'(cmd_beats_r)));

  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_var_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_var_req_valid && !i_var_req_ready |=> o_var_req_valid && $stable(
      o_var_req
  ));

  a_vr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vr_valid && !i_vr_ready |=> o_vr_valid && $stable(
      o_vr_ordinal
  ));

  a_red_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_red_valid && !i_red_ready |=> o_red_valid && $stable(
      o_red_vec
  ));

  a_beats_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_beat_valid && !i_wr_beat_ready |=> o_wr_beat_valid && $stable(
      o_wr_beat
  ));

  a_header_after_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SV_HEADER) && cmd_present |-> (rsp_out_r == '0) && hpush_done_r);

  a_gen_after_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SV_GEN) && cmd_present |-> (rsp_out_r == '0) && gen_pushed_r);

  a_step_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SV_WALK) && (state_nxt != SV_WALK) && !stop |-> state_nxt == SV_FLUSH);

  a_no_command_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_r |-> !cmd_present);

  a_var_reads_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) var_out_r <= VAR_OUT_W'(VAR_READS));

  a_var_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_var_rsp_valid && (state_r != SV_IDLE) |-> var_out_r != '0);

  a_vr_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_push |-> vec_free != '0);

  a_red_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    red_rsp_take && !stop_r |-> !emit_active_r && (fill_r < GROUP_W'(GROUP_ENTRIES)));

  a_owed_beats_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_count >= BUF_CNT_W'(owed_r));

  a_result_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) red_rsp_take && !stop_r |-> pend_valid);

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_rsp_valid |-> rsp_out_r != '0);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SV_IDLE);

  a_buf_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_push |-> buf_room);

  a_start_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    begin_op |=> !asm_full_r && (asm_r == '0) && (fill_r == '0) && !emit_active_r);

  a_clear_no_walk_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear_r && (state_r != SV_IDLE) |-> !walk_push);

endmodule
