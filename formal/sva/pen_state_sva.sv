// ============================================================================
// pen_state_sva.sv : state image checker bound into pen_state
// ============================================================================

module pen_state_sva
  import pen_pkg::*;
#(
    parameter  int unsigned SAVE_DEPTH = 32,
    parameter  int unsigned LOAD_DEPTH = 8,
    localparam int unsigned SAVE_PTR_W = $clog2(SAVE_DEPTH),
    localparam int unsigned LOAD_PTR_W = $clog2(LOAD_DEPTH),
    localparam int unsigned BEAT_SHIFT = $clog2(STRB_W),
    localparam int unsigned BIT_W      = $clog2(DATA_W),
    localparam int unsigned COUNT_W    = 16,
    localparam int unsigned AREA_W     = ADDR_W + 2
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t                      i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [IDENT_W-1:0] i_identity,
    input logic                      i_abort,
    input logic                      i_clear,
    input logic                      i_load,
    input logic                      i_save,
    input logic                      i_done,
    input state_res_t                i_res,
    /* verilator lint_off UNUSEDSIGNAL */
    input state_info_t               i_info,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic    i_rd_req_valid,
    input rd_req_t i_rd_req,
    input logic    i_rd_req_ready,
    input logic    i_rd_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_rsp_t i_rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    i_rd_rsp_ready,

    input logic     i_wr_req_valid,
    input wr_req_t  i_wr_req,
    input logic     i_wr_req_ready,
    input logic     i_wr_beat_valid,
    input wr_beat_t i_wr_beat,
    input logic     i_wr_beat_ready,
    input logic     i_wr_rsp_valid,
    input wr_rsp_t  i_wr_rsp,

    input logic                i_vs_wr_valid,
    input logic    [IDX_W-1:0] i_vs_wr_index,
    input vstate_t             i_vs_wr,
    input logic                i_vs_wr_ready,
    input logic                i_vw_valid,
    input logic    [IORD_W-1:0] i_vw_ordinal,
    input gf2_vec_t            i_vw_vec,
    input logic                i_vw_ready,

    input logic i_var_req_valid,
    input logic i_var_req_ready,
    input logic i_var_rsp_valid,
    input logic i_vr_valid,
    input logic i_vr_ready,
    input logic i_vr_rsp_valid,
    input logic i_red_valid,
    input logic i_red_ready,
    input logic i_red_rsp_valid,
    input logic i_peel_start,
    input logic i_gfinv_done,

    // Image CRC register and its steps, and the beats the save builds
    input logic              i_crc_init,
    input logic              i_crc_step,
    input logic [DATA_W-1:0] i_crc_data,
    input logic [ CRC_W-1:0] i_crc,
    input logic              i_crc_ready,
    input logic              i_built_valid,
    input logic [DATA_W-1:0] i_built_data
);

  // verilog_format: off
  localparam logic [1:0] OP_NONE  = 2'd0;
  localparam logic [1:0] OP_CLEAR = 2'd1;
  localparam logic [1:0] OP_LOAD  = 2'd2;
  localparam logic [1:0] OP_SAVE  = 2'd3;

  localparam logic [1:0] STEP_BODY = 2'd0;
  localparam logic [1:0] STEP_HCRC = 2'd1;
  localparam logic [1:0] STEP_HEAD = 2'd2;
  localparam logic [1:0] STEP_GEN  = 2'd3;

  localparam logic [2:0] USE_INVALID = 3'd0;
  localparam logic [2:0] USE_OPEN    = 3'd1;
  localparam logic [2:0] USE_FREE    = 3'd2;
  localparam logic [2:0] USE_ENTRY   = 3'd3;
  localparam logic [2:0] USE_VECTOR  = 3'd4;
  localparam logic [2:0] USE_NONE    = 3'd5;

  localparam logic [AREA_W-1:0] AREA_BYTES = AREA_W'(STATE_AREA_BYTES);
  // verilog_format: on

  typedef struct packed {
    logic [1:0]        step;
    logic [DATA_W-1:0] data;
  } built_t;

  typedef struct packed {
    logic              vector;
    logic [DATA_W-1:0] bits;
    logic [IDX_W:0]    base;
    logic [IDX_W-1:0]  index;
    logic [IORD_W-1:0] ordinal;
    state_slot_t       slot;
  } vs_beat_t;

  typedef struct packed {
    logic [IORD_W-1:0] ordinal;
    gf2_vec_t          vec;
  } vw_beat_t;

  // ==========================================================================
  // Operation and job
  // ==========================================================================

  logic [1:0]         op_r;
  job_t               job_r;
  logic [IDENT_W-1:0] identity_r;
  logic        aborted_r;
  logic        start;
  logic [15:0] bitmap_beats;

  assign start = i_clear || i_load || i_save;
  assign bitmap_beats = 16'((32'(job_r.n) + DATA_W - 1) >> BIT_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r       <= OP_NONE;
      job_r      <= '0;
      identity_r <= '0;
      aborted_r  <= 1'b0;
    end else if (start) begin
      op_r       <= i_clear ? OP_CLEAR : (i_load ? OP_LOAD : OP_SAVE);
      job_r      <= i_job;
      identity_r <= i_identity;
      aborted_r  <= 1'b0;
    end else begin
      if (i_done) begin
        op_r <= OP_NONE;
      end
      if (i_abort && (op_r != OP_NONE)) begin
        aborted_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Neighbour side: outstanding requests
  // ==========================================================================

  logic [COUNT_W-1:0] rd_beats_out_r;
  logic [COUNT_W-1:0] wr_cmd_out_r;
  logic [COUNT_W-1:0] wr_cmd_full_r;
  logic [        3:0] var_out_r;
  logic [        3:0] vr_out_r;
  logic [        3:0] red_out_r;
  logic               rd_take;
  logic               rd_beat;
  logic               wr_take;
  logic               wr_beat;
  logic               wr_last;
  logic               vs_take;
  logic               vw_take;

  assign rd_take = i_rd_req_valid && i_rd_req_ready;
  assign rd_beat = i_rd_rsp_valid && i_rd_rsp_ready;
  assign wr_take = i_wr_req_valid && i_wr_req_ready;
  assign wr_beat = i_wr_beat_valid && i_wr_beat_ready;
  assign wr_last = wr_beat && i_wr_beat.last;
  assign vs_take = i_vs_wr_valid && i_vs_wr_ready;
  assign vw_take = i_vw_valid && i_vw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_beats_out_r <= '0;
      wr_cmd_out_r   <= '0;
      wr_cmd_full_r  <= '0;
      var_out_r      <= '0;
      vr_out_r       <= '0;
      red_out_r      <= '0;
    end else begin
      rd_beats_out_r <= rd_beats_out_r + (rd_take ? COUNT_W'(i_rd_req.beats) : '0)
                        - COUNT_W'(rd_beat);
      wr_cmd_out_r   <= wr_cmd_out_r + COUNT_W'(wr_take) - COUNT_W'(i_wr_rsp_valid);
      wr_cmd_full_r  <= wr_cmd_full_r + COUNT_W'(wr_last) - COUNT_W'(i_wr_rsp_valid);
      var_out_r      <= var_out_r + 4'(i_var_req_valid && i_var_req_ready)
                        - 4'(i_var_rsp_valid && (var_out_r != '0));
      vr_out_r       <= vr_out_r + 4'(i_vr_valid && i_vr_ready)
                        - 4'(i_vr_rsp_valid && (vr_out_r != '0));
      red_out_r      <= red_out_r + 4'(i_red_valid && i_red_ready)
                        - 4'(i_red_rsp_valid && (red_out_r != '0));
    end
  end

  // ==========================================================================
  // Save and clear: the beats built, in order
  // ==========================================================================

  built_t [SAVE_DEPTH-1:0]      built_r;
  logic   [SAVE_PTR_W-1:0]      built_wr_r;
  logic   [SAVE_PTR_W-1:0]      built_rd_r;
  logic   [SAVE_PTR_W:0]        built_count_r;
  logic   [1:0]                 step_r;
  logic   [COUNT_W-1:0]         step_built_r;
  logic   [COUNT_W-1:0]         body_built_r;
  logic   [STATE_HDR_BEATS-1:0][DATA_W-1:0] hcrc_r;
  logic   [GEN_W-1:0]           head_gen_r;
  logic   [CRC_W-1:0]           head_crc_r;
  logic   [15:0]                head_body_r;
  logic                         saving;
  logic                         hcrc_step;
  logic   [DATA_W-1:0]          head_expect;
  logic   [DATA_W-1:0]          gen_expect;
  built_t                       built_head;
  logic                         save_error_r;

  assign saving     = (op_r == OP_SAVE) || (op_r == OP_CLEAR);
  assign hcrc_step  = (op_r == OP_SAVE) && i_crc_step && !i_built_valid;
  assign built_head = built_r[built_rd_r];

  always_comb begin
    head_expect = hcrc_r[step_built_r[1:0]];
    if (step_built_r == COUNT_W'(STATE_HDR_BEATS - 1)) begin
      head_expect[DATA_W-1-:CRC_W] = i_crc;
    end
    gen_expect = '0;
    if (op_r == OP_SAVE) begin
      gen_expect[GEN_W-1:0]         = head_gen_r;
      gen_expect[GEN_W+:CRC_W]      = head_crc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      built_wr_r    <= '0;
      built_rd_r    <= '0;
      built_count_r <= '0;
      step_r        <= STEP_BODY;
      step_built_r  <= '0;
      body_built_r  <= '0;
      save_error_r  <= 1'b0;
    end else begin
      // A stopped save leaves built beats unwritten, and the next start
      // drops them
      if (start) begin
        built_wr_r    <= '0;
        built_rd_r    <= '0;
        built_count_r <= '0;
      end else begin
        if (i_built_valid) begin
          built_r[built_wr_r].data <= i_built_data;
          built_r[built_wr_r].step <= (op_r == OP_CLEAR) ? STEP_GEN : step_r;
          built_wr_r               <= built_wr_r + 1'b1;
        end
        if (wr_beat) begin
          built_rd_r <= built_rd_r + 1'b1;
        end
        built_count_r <= built_count_r + (SAVE_PTR_W + 1)'(i_built_valid)
                         - (SAVE_PTR_W + 1)'(wr_beat);
      end

      if (i_wr_rsp_valid && i_wr_rsp.bus_error) begin
        save_error_r <= 1'b1;
      end

      // Step of the next beat: step 1 beats pass the CRC as they are built,
      // then the header passes it alone and is built with its CRC
      if (start) begin
        step_r       <= STEP_BODY;
        step_built_r <= '0;
        body_built_r <= '0;
        save_error_r <= 1'b0;
      end else if (op_r == OP_CLEAR) begin
        if (i_built_valid) begin
          step_built_r <= step_built_r + 1'b1;
        end
      end else if (op_r == OP_SAVE) begin
        unique case (step_r)
          STEP_BODY: begin
            if (i_built_valid) begin
              body_built_r <= body_built_r + 1'b1;
            end else if (hcrc_step) begin
              step_r       <= STEP_HCRC;
              step_built_r <= COUNT_W'(1);
            end
          end
          STEP_HCRC: begin
            if (hcrc_step) begin
              step_built_r <= step_built_r + 1'b1;
            end
            if (hcrc_step && (step_built_r == COUNT_W'(STATE_HDR_BEATS - 1))) begin
              step_r       <= STEP_HEAD;
              step_built_r <= '0;
            end
          end
          STEP_HEAD: begin
            if (i_built_valid) begin
              step_built_r <= step_built_r + 1'b1;
            end
            if (i_built_valid && (step_built_r == COUNT_W'(STATE_HDR_BEATS - 1))) begin
              step_r       <= STEP_GEN;
              step_built_r <= '0;
            end
          end
          default: begin
            if (i_built_valid) begin
              step_built_r <= step_built_r + 1'b1;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hcrc_step && (step_r == STEP_BODY)) begin
      hcrc_r[0] <= i_crc_data;
    end else if (hcrc_step && (step_r == STEP_HCRC)) begin
      hcrc_r[step_built_r[1:0]] <= i_crc_data;
    end
    if ((op_r == OP_SAVE) && (step_r == STEP_HEAD) && i_built_valid) begin
      if (step_built_r == '0) begin
        head_gen_r <= i_built_data[64+:GEN_W];
      end
      if (step_built_r == COUNT_W'(STATE_HDR_BEATS - 1)) begin
        head_crc_r  <= i_built_data[DATA_W-1-:CRC_W];
        head_body_r <= i_built_data[64+:16];
      end
    end
  end

  // ==========================================================================
  // Save and clear: the writes
  // ==========================================================================

  logic [ADDR_W-1:0]   cmd_addr_r;
  logic [1:0]          cmd_step_r;
  logic [WBEATS_W-1:0] cmd_left_r;
  logic [WBEATS_W-1:0] cmd_beat_r;
  logic [COUNT_W-1:0]  body_written_r;
  logic [COUNT_W-1:0]  head_written_r;
  logic [COUNT_W-1:0]  gen_written_r;
  logic [ADDR_W-1:0]   beat_addr;
  logic [ADDR_W-1:0]   expect_addr;
  logic [AREA_W-1:0]   wr_start;
  logic [AREA_W-1:0]   wr_end;
  logic [AREA_W-1:0]   in_start;
  logic [AREA_W-1:0]   in_end;

  assign beat_addr = cmd_addr_r + ADDR_W'({cmd_beat_r, BEAT_SHIFT'(0)});

  always_comb begin
    unique case (built_head.step)
      STEP_BODY: expect_addr = job_r.state_out + ADDR_W'(STATE_HDR_BEATS * STRB_W)
                               + ADDR_W'({body_written_r, BEAT_SHIFT'(0)});
      STEP_HEAD: expect_addr = job_r.state_out + ADDR_W'({head_written_r, BEAT_SHIFT'(0)});
      default:   expect_addr = job_r.scratch_base;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_left_r     <= '0;
      cmd_beat_r     <= '0;
      body_written_r <= '0;
      head_written_r <= '0;
      gen_written_r  <= '0;
    end else begin
      if (wr_take) begin
        cmd_addr_r <= i_wr_req.addr;
        cmd_step_r <= built_head.step;
        cmd_left_r <= i_wr_req.beats;
        cmd_beat_r <= '0;
      end else if (wr_beat) begin
        cmd_left_r <= cmd_left_r - 1'b1;
        cmd_beat_r <= cmd_beat_r + 1'b1;
      end
      if (start) begin
        body_written_r <= '0;
        head_written_r <= '0;
        gen_written_r  <= '0;
      end else if (wr_beat) begin
        unique case (built_head.step)
          STEP_BODY: body_written_r <= body_written_r + 1'b1;
          STEP_HEAD: head_written_r <= head_written_r + 1'b1;
          default:   gen_written_r <= gen_written_r + 1'b1;
        endcase
      end
    end
  end

  // Range of a write command, and the image that state-in may hold
  assign wr_start = AREA_W'(i_wr_req.addr);
  assign wr_end   = wr_start + AREA_W'({i_wr_req.beats, BEAT_SHIFT'(0)});
  assign in_start = AREA_W'(i_job.state_in);
  assign in_end   = in_start + AREA_BYTES;

  // ==========================================================================
  // Load: header, generation word and the use of each image beat
  // ==========================================================================

  logic [STATE_HDR_BEATS-1:0][DATA_W-1:0] hdr_beats_r;
  /* verilator lint_off UNUSEDSIGNAL */
  state_hdr_t                             hdr;
  gen_word_t                              gen_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COUNT_W-1:0]                     rcv_r;
  logic [COUNT_W-1:0]                     rd_cmds_r;
  logic [COUNT_W-1:0]                     data_req_r;
  logic                                   stopped_r;
  logic                                   header_ok;
  logic                                   loading;
  logic                                   data_beat;
  logic [COUNT_W-1:0]                     data_total;
  logic [COUNT_W-1:0]                     data_rcv_r;
  logic [COUNT_W-1:0]                     body_left_r;
  logic [2:0]                             group_left_r;
  logic [2:0]                             beat_use;
  logic [IORD_W-1:0]                      ordinal_r;
  logic [DATA_W-1:0]                      entries_r;
  logic [1:0]                             entry_pos_r;
  // The reserved bits of an entry word carry nothing to check
  /* verilator lint_off UNUSEDSIGNAL */
  state_entry_t                           entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DATA_W-1:0]                      free_beat_r;
  logic                                   free_seen_r;
  logic [AREA_W-1:0]                      data_addr;

  assign hdr        = state_hdr_t'(hdr_beats_r);
  assign loading    = (op_r == OP_LOAD);
  assign data_beat  = loading && rd_beat && (rcv_r > COUNT_W'(STATE_HDR_BEATS)) && !stopped_r
                      && !i_rd_rsp.bus_error && !i_rd_rsp.ecc_error && !(i_abort && !start);
  assign data_total = 16'(bitmap_beats * 2) + hdr.body_beats;
  assign data_addr  = AREA_W'(job_r.state_in) + AREA_W'(STATE_HDR_BEATS * STRB_W)
                      + AREA_W'({data_req_r, BEAT_SHIFT'(0)});
  assign entry      = state_entry_t'(entries_r[32*entry_pos_r+:32]);

  // Checks of state-in on its header and generation word
  assign header_ok = (hdr.magic == STATE_MAGIC) && (hdr.version == STATE_VERSION)
      && ((hdr.kind == STATE_ELIM) || (hdr.kind == STATE_ERASURES))
      && !((hdr.kind == STATE_ELIM) && (job_r.kind == KIND_RS))
      && (hdr.profile == job_r.profile) && (hdr.identity == identity_r)
      && (hdr.n == 16'(job_r.n)) && (hdr.k == 16'(job_r.k))
      && (hdr.seg_size == job_r.seg_size) && (hdr.stride == job_r.stride)
      && (hdr.block_base == job_r.block_base) && (hdr.scratch_base == job_r.scratch_base)
      && (hdr.trailers == job_r.flags.trailers)
      && (hdr.restore_parity == job_r.flags.restore_parity)
      && ((hdr.kind == STATE_ELIM) ? (hdr.body_beats <= 16'(STATE_BODY_MAX)) :
                                     (hdr.body_beats == '0))
      && (hdr.generation != GEN_NONE) && (gen_r.generation == hdr.generation)
      && (gen_r.crc == hdr.crc);

  // Use of a data beat by its position in the image
  always_comb begin
    if (data_rcv_r < bitmap_beats) begin
      beat_use = USE_INVALID;
    end else if (data_rcv_r < 16'(bitmap_beats * 2)) begin
      beat_use = USE_OPEN;
    end else if (body_left_r == '0) begin
      beat_use = USE_NONE;
    end else if (!free_seen_r) begin
      beat_use = USE_FREE;
    end else if (group_left_r == '0) begin
      beat_use = USE_ENTRY;
    end else begin
      beat_use = USE_VECTOR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rcv_r        <= '0;
      rd_cmds_r    <= '0;
      data_req_r   <= '0;
      stopped_r    <= 1'b0;
      data_rcv_r   <= '0;
      body_left_r  <= '0;
      group_left_r <= '0;
      ordinal_r    <= '0;
      entry_pos_r  <= '0;
      free_seen_r  <= 1'b0;
    end else if (i_load) begin
      rcv_r        <= '0;
      rd_cmds_r    <= '0;
      data_req_r   <= '0;
      stopped_r    <= 1'b0;
      data_rcv_r   <= '0;
      group_left_r <= '0;
      ordinal_r    <= '0;
      entry_pos_r  <= '0;
      free_seen_r  <= 1'b0;
    end else if (loading) begin
      if (rd_beat) begin
        rcv_r <= rcv_r + 1'b1;
      end
      if (rd_take) begin
        rd_cmds_r <= rd_cmds_r + 1'b1;
        if (rd_cmds_r >= COUNT_W'(2)) begin
          data_req_r <= data_req_r + COUNT_W'(i_rd_req.beats);
        end
      end
      if ((rd_beat && (i_rd_rsp.bus_error || i_rd_rsp.ecc_error)) || i_abort) begin
        stopped_r <= 1'b1;
      end
      if (rd_beat && (rcv_r == COUNT_W'(STATE_HDR_BEATS))) begin
        body_left_r <= hdr.body_beats;
      end
      if (data_beat) begin
        data_rcv_r <= data_rcv_r + 1'b1;
        unique case (beat_use)
          USE_FREE: begin
            free_seen_r <= 1'b1;
            body_left_r <= body_left_r - 1'b1;
          end
          USE_ENTRY: begin
            body_left_r  <= body_left_r - 1'b1;
            group_left_r <= (body_left_r > 16'(ENTRIES_PER_BEAT)) ? 3'(ENTRIES_PER_BEAT) :
                            3'(body_left_r - 1'b1);
            entry_pos_r  <= '0;
          end
          USE_VECTOR: begin
            body_left_r  <= body_left_r - 1'b1;
            group_left_r <= group_left_r - 1'b1;
            entry_pos_r  <= entry_pos_r + 1'b1;
            ordinal_r    <= ordinal_r + 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      free_beat_r <= '0;
    end
    if (loading && rd_beat && (rcv_r < COUNT_W'(STATE_HDR_BEATS))) begin
      hdr_beats_r[rcv_r[1:0]] <= i_rd_rsp.data;
    end
    if (loading && rd_beat && (rcv_r == COUNT_W'(STATE_HDR_BEATS))) begin
      gen_r <= gen_word_t'(i_rd_rsp.data);
    end
    if (data_beat && (beat_use == USE_ENTRY)) begin
      entries_r <= i_rd_rsp.data;
    end
    if (data_beat && (beat_use == USE_FREE)) begin
      free_beat_r <= i_rd_rsp.data;
    end
  end

  // ==========================================================================
  // Load: model queues of the consumers
  // ==========================================================================

  // CRC: every data beat, then the four header beats with the CRC field zero
  logic [LOAD_DEPTH-1:0][DATA_W-1:0] crcq_r;
  logic [LOAD_PTR_W-1:0]             crcq_wr_r;
  logic [LOAD_PTR_W-1:0]             crcq_rd_r;
  logic [LOAD_PTR_W:0]               crcq_count_r;
  logic [COUNT_W-1:0]                crc_steps_r;
  logic [DATA_W-1:0]                 crc_expect;
  logic                              load_step;

  assign load_step = loading && i_crc_step;

  always_comb begin
    crc_expect = crcq_r[crcq_rd_r];
    if (crc_steps_r >= data_total) begin
      crc_expect = hdr_beats_r[2'(crc_steps_r - data_total)];
      if (crc_steps_r == data_total + COUNT_W'(STATE_HDR_BEATS - 1)) begin
        crc_expect[DATA_W-1-:CRC_W] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
      crcq_wr_r    <= '0;
      crcq_rd_r    <= '0;
      crcq_count_r <= '0;
      crc_steps_r  <= '0;
    end else begin
      if (data_beat) begin
        crcq_r[crcq_wr_r] <= i_rd_rsp.data;
        crcq_wr_r         <= crcq_wr_r + 1'b1;
      end
      if (load_step && (crc_steps_r < data_total)) begin
        crcq_rd_r <= crcq_rd_r + 1'b1;
      end
      crcq_count_r <= crcq_count_r + (LOAD_PTR_W + 1)'(data_beat)
                      - (LOAD_PTR_W + 1)'(load_step && (crc_steps_r < data_total));
      if (load_step) begin
        crc_steps_r <= crc_steps_r + 1'b1;
      end
    end
  end

  // Variable state writes: a word for every invalid bitmap bit below n, and
  // one for the variable of every vector beat
  vs_beat_t [LOAD_DEPTH-1:0] vsq_r;
  logic     [LOAD_PTR_W-1:0] vsq_wr_r;
  logic     [LOAD_PTR_W-1:0] vsq_rd_r;
  logic     [LOAD_PTR_W:0]   vsq_count_r;
  logic     [BIT_W-1:0]      vs_bit_r;
  vs_beat_t                  vs_head;
  vs_beat_t                  vs_in;
  logic                      vs_push;
  logic                      vs_pop;
  logic     [IDX_W:0]        vs_index;
  vstate_t                   vs_expect;

  assign vs_head  = vsq_r[vsq_rd_r];
  assign vs_push  = data_beat && ((beat_use == USE_INVALID) || (beat_use == USE_VECTOR));
  assign vs_index = vs_head.base + (IDX_W + 1)'(vs_bit_r);
  assign vs_pop   = vs_take && (vs_head.vector || (vs_bit_r == '1)
                                || (vs_index == (IDX_W + 1)'(job_r.n - 1'b1)));

  always_comb begin
    vs_in         = '0;
    vs_in.vector  = (beat_use == USE_VECTOR);
    vs_in.bits    = i_rd_rsp.data;
    vs_in.base    = (IDX_W + 1)'({data_rcv_r, BIT_W'(0)});
    vs_in.index   = entry.index;
    vs_in.ordinal = ordinal_r;
    vs_in.slot    = entry.slot;
    vs_expect     = '0;
    if (vs_head.vector) begin
      vs_expect.erased    = 1'b1;
      vs_expect.ordinal   = ORD_W'(vs_head.ordinal);
      vs_expect.rec_index = REC_W'(vs_head.slot);
    end else begin
      vs_expect.erased   = vs_head.bits[vs_bit_r];
      vs_expect.resolved = vs_head.bits[vs_bit_r];
      vs_expect.zero_vec = vs_head.bits[vs_bit_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
      vsq_wr_r    <= '0;
      vsq_rd_r    <= '0;
      vsq_count_r <= '0;
      vs_bit_r    <= '0;
    end else begin
      if (vs_push) begin
        vsq_r[vsq_wr_r] <= vs_in;
        vsq_wr_r        <= vsq_wr_r + 1'b1;
      end
      if (vs_pop) begin
        vsq_rd_r <= vsq_rd_r + 1'b1;
        vs_bit_r <= '0;
      end else if (vs_take) begin
        vs_bit_r <= vs_bit_r + 1'b1;
      end
      vsq_count_r <= vsq_count_r + (LOAD_PTR_W + 1)'(vs_push) - (LOAD_PTR_W + 1)'(vs_pop);
    end
  end

  // Vector writes: one for every vector beat, at the rank of its variable
  vw_beat_t [LOAD_DEPTH-1:0] vwq_r;
  logic     [LOAD_PTR_W-1:0] vwq_wr_r;
  logic     [LOAD_PTR_W-1:0] vwq_rd_r;
  logic     [LOAD_PTR_W:0]   vwq_count_r;
  logic                      vw_push;

  assign vw_push = data_beat && (beat_use == USE_VECTOR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
      vwq_wr_r    <= '0;
      vwq_rd_r    <= '0;
      vwq_count_r <= '0;
    end else begin
      if (vw_push) begin
        vwq_r[vwq_wr_r] <= {ordinal_r, i_rd_rsp.data};
        vwq_wr_r        <= vwq_wr_r + 1'b1;
      end
      if (vw_take) begin
        vwq_rd_r <= vwq_rd_r + 1'b1;
      end
      vwq_count_r <= vwq_count_r + (LOAD_PTR_W + 1)'(vw_push) - (LOAD_PTR_W + 1)'(vw_take);
    end
  end

  // Every operation that steps the CRC presets it first, once
  logic crc_preset_r;
  logic crc_stepped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_preset_r  <= 1'b0;
      crc_stepped_r <= 1'b0;
    end else if (start) begin
      crc_preset_r  <= i_crc_init;
      crc_stepped_r <= 1'b0;
    end else begin
      crc_preset_r  <= crc_preset_r || i_crc_init;
      crc_stepped_r <= crc_stepped_r || i_crc_step;
    end
  end

  // The compare is made two cycles before o_done, and the register holds
  // until the next start
  logic [CRC_W-1:0] crc_prev_r;

  always_ff @(posedge i_clk) begin
    crc_prev_r <= i_crc;
  end

  // ==========================================================================
  // Neighbour rules
  // ==========================================================================

  e_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !start || (((op_r == OP_NONE) || i_done) && (2'(i_clear) + 2'(i_load) + 2'(i_save) == 2'd1)));

  e_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start || (op_r == OP_NONE) || ((i_job == job_r) && (i_identity == identity_r)));

  // A RESUME never clears the generation word
  e_clear_not_resume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_clear && (i_job.opcode == OPC_RESUME)));

  e_no_abort_in_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_abort && (op_r == OP_SAVE)));

  e_rs_result_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((i_peel_start || i_gfinv_done) && (op_r == OP_SAVE)));

  e_rd_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rd_rsp_valid || (rd_beats_out_r != '0));

  e_wr_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_wr_rsp_valid || (wr_cmd_full_r != '0));

  // The variable state and vector ports are shared, so their responses
  // are bound only while a save runs
  e_var_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_var_rsp_valid && (op_r == OP_SAVE)) || (var_out_r != '0));

  e_vr_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_vr_rsp_valid && (op_r == OP_SAVE)) || (vr_out_r != '0));

  e_red_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_red_rsp_valid && (op_r == OP_SAVE)) || (red_out_r != '0));

  // State-out and the generation word lie outside the area of state-in
  e_state_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_save && (i_job.opcode == OPC_RESUME))
      || (((AREA_W'(i_job.state_out) + AREA_BYTES <= in_start) || (in_end <= AREA_W'(i_job.state_out)))
          && ((AREA_W'(i_job.scratch_base) + AREA_W'(STRB_W) <= in_start)
              || (in_end <= AREA_W'(i_job.scratch_base)))));

  // ==========================================================================
  // Save: every beat built is written once, at its address, in order
  // ==========================================================================

  p_save_model_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_built_valid || (built_count_r < (SAVE_PTR_W + 1)'(SAVE_DEPTH)));

  p_save_built_in_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_built_valid || saving);

  // A step 1 beat passes the CRC as it is built
  p_save_body_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((op_r == OP_SAVE) && (step_r == STEP_BODY) && i_built_valid)
      || (i_crc_step && (i_crc_data == i_built_data)));

  // The header passes the CRC alone, four beats, before any of it is built
  p_save_hcrc_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((op_r == OP_SAVE) && (step_r == STEP_HCRC)) || !i_built_valid);

  // Header beats as they passed the CRC, with the final CRC in place
  p_save_header_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((op_r == OP_SAVE) && (step_r == STEP_HEAD) && i_built_valid)
      || ((i_built_data == head_expect) && i_crc_ready && !i_crc_step));

  p_save_gen_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_built_valid && (((op_r == OP_SAVE) && (step_r == STEP_GEN)) || (op_r == OP_CLEAR)))
      || ((step_built_r == '0) && (i_built_data == gen_expect) && !i_crc_step));

  // The length of the image matches the body beats field of its header
  p_save_image_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((op_r == OP_SAVE) && (step_r == STEP_GEN))
      || (body_built_r == 16'(bitmap_beats * 2) + head_body_r));

  p_save_beat_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wr_beat || ((built_count_r != '0) && (i_wr_beat.data == built_head.data)
                   && (i_wr_beat.strb == '1)));

  p_save_beat_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wr_beat || ((cmd_left_r != '0) && (beat_addr == expect_addr)
                   && (built_head.step == cmd_step_r)
                   && (i_wr_beat.last == (cmd_left_r == WBEATS_W'(1)))));

  p_save_gen_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wr_beat && (built_head.step == STEP_GEN)) || (gen_written_r == '0));

  // A command is presented with all its beats built, after those of the
  // command before have left
  p_save_cmd_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_wr_req_valid || (saving && (cmd_left_r == '0) && (i_wr_req.beats != '0)
                          && (built_count_r >= (SAVE_PTR_W + 1)'(i_wr_req.beats))));

  p_save_beat_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wr_beat_valid || (cmd_left_r != '0));

  // ==========================================================================
  // Save: step order of the writes
  // ==========================================================================

  // The header waits for the response of every step 1 write, and the
  // generation word for that of the header, after a save with no error
  p_save_header_after_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wr_req_valid && (built_head.step == STEP_HEAD))
      || ((wr_cmd_out_r == '0) && (head_written_r == '0) && !save_error_r));

  p_save_gen_after_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wr_req_valid && (built_head.step == STEP_GEN))
      || ((wr_cmd_out_r == '0) && !save_error_r
          && ((op_r == OP_CLEAR)
              || (head_written_r == COUNT_W'(STATE_HDR_BEATS)) && (step_r == STEP_GEN))));

  // A write of a RESUME never touches the area of state-in
  p_no_write_state_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wr_req_valid && (job_r.opcode == OPC_RESUME))
      || (wr_end <= in_start) || (in_end <= wr_start));

  p_save_done_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_done && saving && !i_res.bus_error && !i_res.ecc_error && !aborted_r)
      || ((built_count_r == '0) && (cmd_left_r == '0) && (wr_cmd_out_r == '0)
          && (gen_written_r == COUNT_W'(1))
          && ((op_r == OP_CLEAR) || (step_r == STEP_GEN))));

  p_save_done_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_done && saving) || ((cmd_left_r == '0) && (wr_cmd_out_r == '0) && !i_wr_req_valid));

  // ==========================================================================
  // Load: reads
  // ==========================================================================

  p_load_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rd_req_valid || (loading
      && ((rd_cmds_r == '0) ? ((i_rd_req.addr == job_r.state_in)
                               && (i_rd_req.beats == BEATS_W'(STATE_HDR_BEATS))) :
          (rd_cmds_r == COUNT_W'(1)) ? ((i_rd_req.addr == job_r.scratch_base)
                                        && (i_rd_req.beats == BEATS_W'(1))) :
          ((rcv_r > COUNT_W'(STATE_HDR_BEATS)) && header_ok
           && (AREA_W'(i_rd_req.addr) == data_addr) && (i_rd_req.beats != '0)
           && (data_req_r + COUNT_W'(i_rd_req.beats) <= data_total)))));

  // ==========================================================================
  // Load: every data beat reaches its consumers once, in order
  // ==========================================================================

  p_crc_preset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_crc_step && ((op_r == OP_LOAD) || (op_r == OP_SAVE)))
      || (crc_preset_r && !i_crc_init));

  p_crc_preset_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_crc_init && !start) || (!crc_preset_r && !crc_stepped_r && i_crc_ready));

  p_load_model_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (crcq_count_r < (LOAD_PTR_W + 1)'(LOAD_DEPTH)) && (vsq_count_r < (LOAD_PTR_W + 1)'(LOAD_DEPTH))
      && (vwq_count_r < (LOAD_PTR_W + 1)'(LOAD_DEPTH)));

  p_load_crc_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(load_step && !stopped_r)
      || ((crc_steps_r < data_total + COUNT_W'(STATE_HDR_BEATS)) && (i_crc_data == crc_expect)
          && ((crc_steps_r >= data_total) || (crcq_count_r != '0))));

  p_load_vs_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !vs_take || ((vsq_count_r != '0) && (i_vs_wr == vs_expect)
                   && ((IDX_W + 1)'(i_vs_wr_index)
                       == (vs_head.vector ? (IDX_W + 1)'(vs_head.index) : vs_index))));

  p_load_vw_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !vw_take || ((vwq_count_r != '0) && ({i_vw_ordinal, i_vw_vec} == vwq_r[vwq_rd_r])));

  // No write into pen_peel or pen_inact for a header that failed its checks,
  // and after a stop none but a write still on offer from before it
  logic vs_offered_r;
  logic vw_offered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vs_offered_r <= 1'b0;
      vw_offered_r <= 1'b0;
    end else begin
      vs_offered_r <= i_vs_wr_valid && !i_vs_wr_ready;
      vw_offered_r <= i_vw_valid && !i_vw_ready;
    end
  end

  p_load_write_after_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_vs_wr_valid
       || (loading && (rcv_r > COUNT_W'(STATE_HDR_BEATS)) && header_ok && (!stopped_r || vs_offered_r)))
      && (!i_vw_valid
          || (loading && (rcv_r > COUNT_W'(STATE_HDR_BEATS)) && header_ok
              && (!stopped_r || vw_offered_r))));

  // A load ends clean only once every beat has been delivered and the CRC
  // of the image equals the header field
  p_load_clean_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_done && loading && !i_res.bad && !i_res.bus_error && !i_res.ecc_error && !aborted_r)
      || (header_ok && (data_rcv_r == data_total)
          && (crc_steps_r == data_total + COUNT_W'(STATE_HDR_BEATS))
          && (crc_prev_r == hdr.crc) && (crcq_count_r == '0) && (vsq_count_r == '0)
          && (vwq_count_r == '0) && (i_info.free == free_beat_r)));

  p_load_bad_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_done && loading && i_res.bad)
      || (!i_res.bus_error && !i_res.ecc_error && (rcv_r > COUNT_W'(STATE_HDR_BEATS))
          && (!header_ok
              || ((crc_steps_r == data_total + COUNT_W'(STATE_HDR_BEATS))
                  && (crc_prev_r != hdr.crc)))));

  p_load_header_bad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_done && loading && (rcv_r > COUNT_W'(STATE_HDR_BEATS)) && !header_ok)
      || i_res.bad || i_res.bus_error || i_res.ecc_error || aborted_r);

endmodule
