// ============================================================================
// pen_state_load.sv : state image read, check and restore
// ============================================================================

module pen_state_load
  import pen_pkg::*;
  import pen_state_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the addresses, flags and shape of the job are read
    input  job_t                      i_job,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [IDENT_W-1:0] i_identity,
    input  logic                      i_abort,
    input  logic                      i_start,
    output logic                      o_busy,
    output logic                      o_done,
    output state_res_t                o_res,
    output state_info_t               o_info,

    // Image CRC register of pen_state
    output logic              o_crc_init,
    output logic              o_crc_step,
    output logic [DATA_W-1:0] o_crc_data,
    input  logic [ CRC_W-1:0] i_crc,
    input  logic              i_crc_ready,

    // Read port of pen_axi
    output logic    o_rd_req_valid,
    output rd_req_t o_rd_req,
    input  logic    i_rd_req_ready,
    input  logic    i_rd_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Beats are counted, so the last flag of a command is not needed
    input  rd_rsp_t i_rd_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic    o_rd_rsp_ready,

    // Variable state of pen_peel
    output logic                o_vs_wr_valid,
    output logic    [IDX_W-1:0] o_vs_wr_index,
    output vstate_t             o_vs_wr,
    input  logic                i_vs_wr_ready,

    // Coefficient vectors of pen_inact
    output logic                  o_vw_valid,
    output logic     [IORD_W-1:0] o_vw_ordinal,
    output gf2_vec_t              o_vw_vec,
    input  logic                  i_vw_ready
);

  localparam int unsigned OUT_W = SBEATS_W + 1;
  localparam int unsigned BITMAP_W = $clog2(STATE_BITMAP_MAX + 1);
  localparam int unsigned CHECKS = 17;
  localparam int unsigned CMD_SHIFT = $clog2(IMAGE_CMD_MAX * STRB_W);
  localparam logic [ADDR_W-1:0] DATA_OFFSET = ADDR_W'(STATE_HDR_BEATS * STRB_W);
  localparam int unsigned TAKE_DEPTH = 4;
  localparam int unsigned TAKE_CNT_W = $clog2(TAKE_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  ld_state_e                                      state_r;
  ld_state_e                                      state_nxt;
  logic                                           stop;
  logic                                           finish;
  logic                                           bus_error_r;
  logic                                           ecc_error_r;
  logic                                           bad_r;
  logic                                           done_r;

  // read requests
  logic                                           req_valid_r;
  rd_req_t                                        req_r;
  logic                                           req_take;
  logic                                           gen_pending_r;
  logic         [       SBEATS_W-1:0]             req_left_r;
  logic         [         ADDR_W-1:0]             data_addr_r;
  logic         [         ADDR_W-1:0]             second_addr_r;
  logic                                           second_r;
  logic                                           rsp_ready;
  logic                                           req_load;
  logic         [        BEATS_W-1:0]             req_chunk;
  logic         [          OUT_W-1:0]             issued_r;
  logic         [          OUT_W-1:0]             received_r;
  logic                                           none_out;

  // responses
  logic                                           rsp_take;
  logic                                           rsp_error;
  logic         [                2:0]             head_count_r;
  logic         [STATE_HDR_BEATS-1:0][DATA_W-1:0] hdr_beats_r;
  // verilator lint_off UNUSEDSIGNAL
  // Reserved bits and the counts of the header reach only the CRC
  state_hdr_t                                     hdr;
  gen_word_t                                      gen_r;
  // verilator lint_on UNUSEDSIGNAL

  // header checks
  logic         [         CHECKS-1:0]             check;
  logic         [         CHECKS-1:0]             check_ok_r;
  logic         [       BITMAP_W-1:0]             bitmap_beats;
  logic         [       SBEATS_W-1:0]             data_total_r;

  // beat pipeline
  logic                                           take_push;
  logic                                           draining;
  logic                                           take_pop;
  logic                                           take_valid;
  logic         [         DATA_W-1:0]             take_data;
  logic         [     TAKE_CNT_W-1:0]             take_free;
  logic                                           beat_valid_r;
  logic         [         DATA_W-1:0]             beat_r;
  logic         [       SBEATS_W-1:0]             crc_left_r;
  logic         [            IDX_W:0]             last_r;
  logic         [       BITMAP_W-1:0]             invalid_left_r;
  logic         [       BITMAP_W-1:0]             open_left_r;
  logic                                           free_pending_r;
  logic         [       SBEATS_W-1:0]             body_left_r;
  logic         [        GROUP_W-1:0]             group_left_r;
  beat_kind_e                                     pop_kind;

  // parse stage
  logic                                           parse_valid_r;
  beat_kind_e                                     parse_kind_r;
  logic         [         DATA_W-1:0]             parse_data_r;
  logic                                           parse_ready;
  logic                                           parse_finish;
  logic         [            IDX_W:0]             bit_index_r;
  logic                                           bitmap_last;
  logic                                           invalid_bit;
  logic         [  GROUP_ENTRIES-1:0][      31:0] entries_r;
  logic         [        GROUP_W-1:0]             entry_pos_r;
  // verilator lint_off UNUSEDSIGNAL
  // Reserved bits of an entry
  state_entry_t                                   entry;
  // verilator lint_on UNUSEDSIGNAL
  logic         [         IORD_W-1:0]             ordinal_r;
  logic                                           vs_sent_r;
  logic                                           vw_sent_r;
  vs_write_t                                      vs_in;
  vs_write_t                                      vs_out;
  logic                                           vs_out_valid;
  logic                                           vs_out_empty;
  logic         [      OUT_CNT_W-1:0]             vs_free;
  vw_write_t                                      vw_in;
  vw_write_t                                      vw_out;
  logic                                           vw_out_valid;
  logic                                           vw_out_empty;
  logic         [      OUT_CNT_W-1:0]             vw_free;
  logic                                           vs_offer;
  logic                                           vw_offer;
  logic                                           vs_held_r;
  logic                                           vw_held_r;
  logic                                           vs_want;
  logic                                           vw_want;
  logic                                           vs_take;
  logic                                           vw_take;
  gf2_vec_t                                       free_r;

  // header CRC
  logic         [     HDR_BEAT_W-1:0]             hcrc_beat_r;
  logic         [         DATA_W-1:0]             hcrc_data;

  assign hdr = state_hdr_t'(hdr_beats_r);

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // A beat with an error response, or an abort, stops the load. Requests
  // already presented still complete, and every beat they bring is drained.
  assign rsp_take = i_rd_rsp_valid && rsp_ready;
  assign rsp_error = i_rd_rsp.bus_error || i_rd_rsp.ecc_error;
  assign stop      = (rsp_take && rsp_error && (state_r != LD_DRAIN)) ||
                     (i_abort && (state_r != LD_IDLE) && (state_r != LD_DRAIN));

  always_comb begin
    state_nxt = state_r;
    finish    = 1'b0;
    unique case (state_r)
      LD_IDLE: begin
        if (i_start) begin
          state_nxt = LD_HEAD;
        end
      end
      LD_HEAD: begin
        if (rsp_take && (head_count_r == 3'(STATE_HDR_BEATS))) begin
          state_nxt = LD_CHECK;
        end
      end
      LD_CHECK: state_nxt = LD_DECIDE;
      LD_DECIDE: begin
        if (&check_ok_r) begin
          state_nxt = LD_DATA;
        end else begin
          state_nxt = LD_IDLE;
          finish    = 1'b1;
        end
      end
      LD_DATA: begin
        if (beat_valid_r && (crc_left_r == SBEATS_W'(1))) begin
          state_nxt = LD_HCRC;
        end
      end
      LD_HCRC: begin
        if (hcrc_beat_r == HDR_BEAT_W'(STATE_HDR_BEATS - 1)) begin
          state_nxt = LD_END;
        end
      end
      LD_END: begin
        if (!parse_valid_r && !take_valid && vs_out_empty && vw_out_empty && i_crc_ready) begin
          state_nxt = LD_IDLE;
          finish    = 1'b1;
        end
      end
      LD_DRAIN: begin
        if (!req_valid_r && none_out && !vs_held_r && !vw_held_r) begin
          state_nxt = LD_IDLE;
          finish    = 1'b1;
        end
      end
      default:  state_nxt = LD_IDLE;
    endcase
    if (stop) begin
      state_nxt = LD_DRAIN;
      finish    = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= LD_IDLE;
      done_r      <= 1'b0;
      bus_error_r <= 1'b0;
      ecc_error_r <= 1'b0;
      bad_r       <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= finish;
      if (i_start && (state_r == LD_IDLE)) begin
        bus_error_r <= 1'b0;
        ecc_error_r <= 1'b0;
        bad_r       <= 1'b0;
      end else begin
        if (stop && rsp_take && rsp_error) begin
          bus_error_r <= i_rd_rsp.bus_error;
          ecc_error_r <= !i_rd_rsp.bus_error;
        end
        if ((state_r == LD_DECIDE) && !(&check_ok_r) && !stop) begin
          bad_r <= 1'b1;
        end
        if ((state_r == LD_END) && finish && (i_crc != hdr.crc)) begin
          bad_r <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================

  // The header and the generation word are asked for together. The bitmaps
  // and the body follow once the header has passed, in commands of at most
  // 4,096 beats.
  assign req_take = req_valid_r && i_rd_req_ready;
  assign req_load  = (state_r == LD_DATA) && (req_left_r != '0) && (!req_valid_r || req_take) &&
                     !stop;
  assign req_chunk = (req_left_r > SBEATS_W'(IMAGE_CMD_MAX)) ? BEATS_W'(IMAGE_CMD_MAX) :
                     BEATS_W'(req_left_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r   <= 1'b0;
      gen_pending_r <= 1'b0;
      req_left_r    <= '0;
    end else begin
      if (i_start && (state_r == LD_IDLE)) begin
        req_valid_r   <= 1'b1;
        gen_pending_r <= 1'b1;
      end else if (req_take && gen_pending_r && !stop) begin
        gen_pending_r <= 1'b0;
      end else if (req_load) begin
        req_valid_r <= 1'b1;
        req_left_r  <= req_left_r - SBEATS_W'(req_chunk);
      end else if (req_take) begin
        req_valid_r <= 1'b0;
      end
      if (stop) begin
        gen_pending_r <= 1'b0;
      end
      if ((state_r == LD_DECIDE) && (&check_ok_r)) begin
        req_left_r <= data_total_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && (state_r == LD_IDLE)) begin
      req_r.addr  <= i_job.state_in;
      req_r.beats <= BEATS_W'(STATE_HDR_BEATS);
    end else if (req_take && gen_pending_r) begin
      req_r.addr  <= i_job.scratch_base;
      req_r.beats <= BEATS_W'(1);
    end else if (req_load) begin
      req_r.addr  <= second_r ? second_addr_r : data_addr_r;
      req_r.beats <= req_chunk;
    end
  end

  // The bitmaps and body need at most two commands. Both addresses are
  // summed from registers while the header is checked.
  always_ff @(posedge i_clk) begin
    if (i_start && (state_r == LD_IDLE)) begin
      data_addr_r <= i_job.state_in;
    end else if (state_r == LD_CHECK) begin
      data_addr_r <= data_addr_r + DATA_OFFSET;
    end
    if (state_r == LD_DECIDE) begin
      second_addr_r <= data_addr_r + (ADDR_W'(1) << CMD_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= 1'b0;
    end else if (state_r == LD_DECIDE) begin
      second_r <= 1'b0;
    end else if (req_load) begin
      second_r <= 1'b1;
    end
  end

  // A stop keeps a presented request valid until it is taken, so its beats
  // are counted and drained with the others. Beats issued and beats received
  // are counted apart, modulo their width, and the handshakes only enable
  // the counters, because the ready and response valid of pen_axi are gated
  // with i_rst_n and arrive too late for an adder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r   <= '0;
      received_r <= '0;
    end else begin
      if (req_take) begin
        issued_r <= issued_r + OUT_W'(req_r.beats);
      end
      if (rsp_take) begin
        received_r <= received_r + 1'b1;
      end
    end
  end

  assign none_out = (issued_r == received_r);

  assign o_rd_req_valid = req_valid_r && i_rst_n;
  assign o_rd_req = req_r;
  // Internal state takes the ready before its reset gate, because every
  // register it steers is reset in the same cycle
  assign rsp_ready = !none_out && ((state_r != LD_DATA) || (take_free > TAKE_CNT_W'(beat_valid_r)));
  assign o_rd_rsp_ready = rsp_ready && i_rst_n;

  // ==========================================================================
  // Header and generation word
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_count_r <= '0;
    end else if (i_start && (state_r == LD_IDLE)) begin
      head_count_r <= '0;
    end else if (rsp_take && (state_r == LD_HEAD)) begin
      head_count_r <= head_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_take && (state_r == LD_HEAD)) begin
      if (head_count_r == 3'(STATE_HDR_BEATS)) begin
        gen_r <= gen_word_t'(i_rd_rsp.data);
      end else begin
        hdr_beats_r[head_count_r[HDR_BEAT_W-1:0]] <= i_rd_rsp.data;
      end
    end
  end

  // Compares of the fields, registered before they are combined
  assign bitmap_beats = BITMAP_W'((i_job.n + CNT_W'(DATA_W - 1)) >> BITMAP_BEAT_W);

  always_comb begin
    check[0] = hdr.magic == STATE_MAGIC;
    check[1] = hdr.version == STATE_VERSION;
    check[2] = (hdr.kind == STATE_ELIM) || (hdr.kind == STATE_ERASURES);
    check[3] = !((hdr.kind == STATE_ELIM) && (i_job.kind == KIND_RS));
    check[4] = hdr.profile == i_job.profile;
    check[5] = hdr.identity == i_identity;
    check[6] = hdr.n == 16'(i_job.n);
    check[7] = hdr.k == 16'(i_job.k);
    check[8] = hdr.seg_size == i_job.seg_size;
    check[9] = hdr.stride == i_job.stride;
    check[10] = hdr.block_base == i_job.block_base;
    check[11] = hdr.scratch_base == i_job.scratch_base;
    check[12] = (hdr.trailers == i_job.flags.trailers) &&
                (hdr.restore_parity == i_job.flags.restore_parity);
    check[13] = (hdr.kind == STATE_ELIM) ? (hdr.body_beats <= BODY_W'(STATE_BODY_MAX)) :
                (hdr.body_beats == '0);
    check[14] = gen_r.generation == hdr.generation;
    check[15] = gen_r.crc == hdr.crc;
    check[16] = hdr.generation != GEN_NONE;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == LD_CHECK) begin
      check_ok_r   <= check;
      data_total_r <= SBEATS_W'({bitmap_beats, 1'b0}) + SBEATS_W'(hdr.body_beats);
    end
  end

  // ==========================================================================
  // Take, CRC and parse of the bitmaps and the body
  // ==========================================================================

  // A taken beat is held in a register, passes the CRC step from there and
  // enters a four-beat queue in front of the parse stage. The CRC thus sees
  // registered data and enable only, and the queue keeps room for the beat
  // in the register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= rsp_take && (state_r == LD_DATA) && !rsp_error && !stop;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_r <= i_rd_rsp.data;
  end

  // The queues are flushed while the load drains, from the cycle after a
  // stop, so that no response of a neighbour steers their wide registers.
  // No write is offered in that state, except one that was on offer when the
  // stop came, which stays until it is taken.
  assign draining  = (state_r == LD_DRAIN);
  assign take_push = beat_valid_r && (state_r == LD_DATA);
  assign take_pop  = take_valid && parse_ready && !draining;

  pen_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(TAKE_DEPTH)
  ) u_take (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(draining),
      .i_push (take_push),
      .i_data (beat_r),
      .i_pop  (take_pop),
      .o_valid(take_valid),
      .o_data (take_data),
      .o_empty(),
      .o_full (),
      .o_free (take_free)
  );

  // Each beat is given its use as it leaves the take queue
  always_comb begin
    if (invalid_left_r != '0) begin
      pop_kind = BT_INVALID;
    end else if (open_left_r != '0) begin
      pop_kind = BT_OPEN;
    end else if (free_pending_r) begin
      pop_kind = BT_FREE;
    end else if (group_left_r == '0) begin
      pop_kind = BT_ENTRY;
    end else begin
      pop_kind = BT_VECTOR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == LD_DECIDE) begin
      invalid_left_r <= bitmap_beats;
      open_left_r    <= bitmap_beats;
      free_pending_r <= (hdr.kind == STATE_ELIM) && (hdr.body_beats != '0);
      body_left_r    <= SBEATS_W'(hdr.body_beats);
      group_left_r   <= '0;
    end else if (take_pop) begin
      unique case (pop_kind)
        BT_INVALID: invalid_left_r <= invalid_left_r - 1'b1;
        BT_OPEN:    open_left_r <= open_left_r - 1'b1;
        BT_FREE: begin
          free_pending_r <= 1'b0;
          body_left_r    <= body_left_r - 1'b1;
        end
        BT_ENTRY: begin
          body_left_r <= body_left_r - 1'b1;
          if (body_left_r > SBEATS_W'(GROUP_ENTRIES)) begin
            group_left_r <= GROUP_W'(GROUP_ENTRIES);
          end else begin
            group_left_r <= GROUP_W'(body_left_r - 1'b1);
          end
        end
        default: begin
          body_left_r  <= body_left_r - 1'b1;
          group_left_r <= group_left_r - 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && (state_r == LD_IDLE)) begin
      last_r <= (IDX_W + 1)'(i_job.n - 1'b1);
    end
    if (state_r == LD_DECIDE) begin
      crc_left_r <= data_total_r;
    end else if (beat_valid_r) begin
      crc_left_r <= crc_left_r - 1'b1;
    end
  end

  // Parse stage
  assign entry = state_entry_t'(entries_r[entry_pos_r[GROUP_W-2:0]]);
  assign bitmap_last = (bit_index_r[BITMAP_BEAT_W-1:0] == '1) || (bit_index_r == last_r);
  // Variable state and vector writes leave through two-entry queues, so the
  // parse stage sees their room in registers and not the readies of the
  // neighbours
  assign vs_take = vs_want && (vs_free != '0);
  assign vw_take = vw_want && (vw_free != '0);

  always_comb begin
    unique case (parse_kind_r)
      BT_INVALID: parse_finish = vs_take && bitmap_last;
      BT_VECTOR:  parse_finish = (vs_sent_r || vs_take) && (vw_sent_r || vw_take);
      default:    parse_finish = 1'b1;
    endcase
  end

  assign parse_ready = !parse_valid_r || parse_finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parse_valid_r <= 1'b0;
      vs_sent_r     <= 1'b0;
      vw_sent_r     <= 1'b0;
    end else begin
      if (stop) begin
        parse_valid_r <= 1'b0;
      end else if (take_pop) begin
        parse_valid_r <= 1'b1;
      end else if (parse_finish) begin
        parse_valid_r <= 1'b0;
      end
      if (stop || parse_finish) begin
        vs_sent_r <= 1'b0;
        vw_sent_r <= 1'b0;
      end else begin
        vs_sent_r <= vs_sent_r || (vs_take && (parse_kind_r == BT_VECTOR));
        vw_sent_r <= vw_sent_r || vw_take;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_pop) begin
      parse_kind_r <= pop_kind;
      parse_data_r <= take_data;
    end
    if (state_r == LD_DECIDE) begin
      bit_index_r <= '0;
      ordinal_r   <= '0;
    end else begin
      if (vs_take && (parse_kind_r == BT_INVALID)) begin
        bit_index_r <= bit_index_r + 1'b1;
      end
      if (parse_valid_r && parse_finish && (parse_kind_r == BT_VECTOR)) begin
        ordinal_r <= ordinal_r + 1'b1;
      end
    end
    if (parse_valid_r && (parse_kind_r == BT_ENTRY)) begin
      entries_r   <= parse_data_r;
      entry_pos_r <= '0;
    end else if (parse_valid_r && parse_finish && (parse_kind_r == BT_VECTOR)) begin
      entry_pos_r <= entry_pos_r + 1'b1;
    end
    if (i_start && (state_r == LD_IDLE)) begin
      free_r <= '0;
    end else if (parse_valid_r && (parse_kind_r == BT_FREE)) begin
      free_r <= parse_data_r;
    end
  end

  // Invalid bitmap bits write whole state words. An open variable is written
  // again with its vector, after the bitmap has written its word.
  assign invalid_bit = parse_data_r[bit_index_r[BITMAP_BEAT_W-1:0]];

  always_comb begin
    vs_want     = 1'b0;
    vs_in.index = bit_index_r[IDX_W-1:0];
    vs_in.word  = '0;
    if (parse_valid_r && (parse_kind_r == BT_INVALID)) begin
      vs_want             = 1'b1;
      vs_in.word.erased   = invalid_bit;
      vs_in.word.resolved = invalid_bit;
      vs_in.word.zero_vec = invalid_bit;
    end else if (parse_valid_r && (parse_kind_r == BT_VECTOR)) begin
      vs_want              = !vs_sent_r;
      vs_in.index          = entry.index;
      vs_in.word.erased    = 1'b1;
      vs_in.word.ordinal   = ORD_W'(ordinal_r);
      vs_in.word.rec_index = REC_W'(entry.slot);
    end
  end

  assign vw_want       = parse_valid_r && (parse_kind_r == BT_VECTOR) && !vw_sent_r;
  assign vw_in.ordinal = ordinal_r;
  assign vw_in.vec     = parse_data_r;

  pen_fifo #(
      .WIDTH($bits(vs_write_t)),
      .DEPTH(OUT_DEPTH)
  ) u_vs_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(draining && !vs_held_r),
      .i_push (vs_take),
      .i_data (vs_in),
      .i_pop  (vs_offer && i_vs_wr_ready),
      .o_valid(vs_out_valid),
      .o_data (vs_out),
      .o_empty(vs_out_empty),
      .o_full (),
      .o_free (vs_free)
  );

  pen_fifo #(
      .WIDTH($bits(vw_write_t)),
      .DEPTH(OUT_DEPTH)
  ) u_vw_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(draining && !vw_held_r),
      .i_push (vw_take),
      .i_data (vw_in),
      .i_pop  (vw_offer && i_vw_ready),
      .o_valid(vw_out_valid),
      .o_data (vw_out),
      .o_empty(vw_out_empty),
      .o_full (),
      .o_free (vw_free)
  );

  assign vs_offer = vs_out_valid && (!draining || vs_held_r);
  assign vw_offer = vw_out_valid && (!draining || vw_held_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vs_held_r <= 1'b0;
      vw_held_r <= 1'b0;
    end else begin
      vs_held_r <= vs_offer && !i_vs_wr_ready;
      vw_held_r <= vw_offer && !i_vw_ready;
    end
  end

  assign o_vs_wr_valid = vs_offer && i_rst_n;
  assign o_vs_wr_index = vs_out.index;
  assign o_vs_wr       = vs_out.word;
  assign o_vw_valid    = vw_offer && i_rst_n;
  assign o_vw_ordinal  = vw_out.ordinal;
  assign o_vw_vec      = vw_out.vec;

  // ==========================================================================
  // CRC steps
  // ==========================================================================

  // The header follows the body through the CRC, with its CRC field as zero
  always_ff @(posedge i_clk) begin
    if (state_r != LD_HCRC) begin
      hcrc_beat_r <= '0;
    end else begin
      hcrc_beat_r <= hcrc_beat_r + 1'b1;
    end
  end

  always_comb begin
    hcrc_data = hdr_beats_r[hcrc_beat_r];
    if (hcrc_beat_r == HDR_BEAT_W'(STATE_HDR_BEATS - 1)) begin
      hcrc_data[DATA_W-1-:CRC_W] = '0;
    end
  end

  assign o_crc_init           = (state_r == LD_DECIDE);
  assign o_crc_step           = (beat_valid_r && (state_r == LD_DATA)) || (state_r == LD_HCRC);
  assign o_crc_data           = (state_r == LD_HCRC) ? hcrc_data : beat_r;

  // ==========================================================================
  // Result and image fields
  // ==========================================================================

  assign o_busy               = (state_r != LD_IDLE);
  assign o_done               = done_r;
  assign o_res.bad            = bad_r;
  assign o_res.bus_error      = bus_error_r;
  assign o_res.ecc_error      = ecc_error_r;

  assign o_info.kind          = hdr.kind;
  assign o_info.generation    = hdr.generation;
  assign o_info.erased        = CNT_W'(hdr.erased);
  assign o_info.open_count    = CNT_W'(hdr.open_count);
  assign o_info.inactivations = hdr.inactivations;
  assign o_info.free_count    = hdr.free_columns;
  assign o_info.free          = free_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp_valid |-> !none_out);

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_no_request_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LD_DRAIN) && !o_rd_req_valid |=> !o_rd_req_valid);

  a_two_data_commands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_load && second_r |-> req_left_r <= SBEATS_W'(IMAGE_CMD_MAX));

  a_data_after_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && (state_r != LD_HEAD) && (state_r != LD_DRAIN) |-> &check_ok_r);

  a_writes_in_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_vs_wr_valid || o_vw_valid) |-> (state_r == LD_DATA) || (state_r == LD_HCRC)
                                      || (state_r == LD_END) || (state_r == LD_DRAIN));

  a_writes_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vs_wr_valid && !i_vs_wr_ready |=> o_vs_wr_valid && $stable(
      o_vs_wr_index
  ) && $stable(
      o_vs_wr
  ));

  a_vectors_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vw_valid && !i_vw_ready |=> o_vw_valid && $stable(
      o_vw_ordinal
  ) && $stable(
      o_vw_vec
  ));

  a_no_write_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LD_DRAIN) |-> (!o_vs_wr_valid || $past(
      o_vs_wr_valid
  )) && (!o_vw_valid || $past(
      o_vw_valid
  )));

  a_bitmap_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vs_take && (parse_kind_r == BT_INVALID) |-> bit_index_r <= last_r);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == LD_IDLE);

  a_beat_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r && (state_r == LD_DATA) |-> crc_left_r != '0);

endmodule
