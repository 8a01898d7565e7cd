// ============================================================================
// pen_codemem_load.sv : profile image loader and validator
// ============================================================================

module pen_codemem_load
  import pen_pkg::*;
#(
    parameter int unsigned EDGES = EDGE_MAX,
    parameter int unsigned PTRS  = PTR_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // load jobs
    input  logic                      i_load_valid,
    input  load_cmd_t                 i_load,
    output logic                      o_load_ready,
    output logic                      o_load_done,
    output outcome_e                  o_load_outcome,
    input  logic                      i_abort,
    input  logic       [PROFILES-1:0] i_slot_busy,
    input  prof_info_t [PROFILES-1:0] i_prof,

    // slot updates
    output logic                    o_slot_start,
    output logic                    o_slot_shape,
    output logic                    o_slot_ready,
    output logic       [PROF_W-1:0] o_slot,
    output prof_info_t              o_slot_info,

    // image reads
    output logic    o_rd_req_valid,
    output rd_req_t o_rd_req,
    input  logic    i_rd_req_ready,
    input  logic    i_rd_rsp_valid,
    // Beats are counted, so the last flag of a command is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_rsp_t i_rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    o_rd_rsp_ready,

    // pointer RAM
    output logic              o_ptr_req,
    output logic              o_ptr_we,
    output logic [ PTR_W-1:0] o_ptr_addr,
    output logic [EOFS_W-1:0] o_ptr_wdata,
    input  logic              i_ptr_gnt,
    input  logic              i_ptr_rvalid,
    input  logic [EOFS_W-1:0] i_ptr_rdata,
    input  logic              i_ptr_ue,

    // edge RAM writes
    output logic              o_col_req,
    output logic              o_row_req,
    output logic [EDGE_W-1:0] o_edge_addr,
    output logic [EDGE_W-1:0] o_edge_wdata,
    input  logic              i_col_gnt,
    input  logic              i_row_gnt
);

  // Rows left after some levels of 3:2 compressors, and the levels that
  // leave two
  function automatic int unsigned rows_left(input int unsigned rows, input int unsigned levels);
    int unsigned count;
    count = rows;
    for (int unsigned level = 0; level < levels; level++) begin
      count = count / 3 * 2 + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned tree_levels(input int unsigned rows);
    int unsigned levels;
    levels = 0;
    for (int unsigned level = 0; level < rows; level++) begin
      if (rows_left(rows, level) > 2) begin
        levels = level + 1;
      end
    end
    return levels;
  endfunction

  localparam int unsigned CHUNK_BEATS = 256;
  localparam int unsigned HEADER_BEATS = 2;
  localparam int unsigned OFFSET_W = BEATS_W + 4;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned BOUNDS = 4;
  localparam int unsigned BOUND_PTR = $clog2(BOUNDS);
  localparam int unsigned SUM_W = 32;
  localparam int unsigned HALF_W = SUM_W / 2;
  localparam int unsigned SUMS = 4;
  localparam int unsigned SUM_COL1 = 0;
  localparam int unsigned SUM_COL2 = 1;
  localparam int unsigned SUM_ROW1 = 2;
  localparam int unsigned SUM_ROW2 = 3;
  localparam int unsigned FACTOR_W = 17;
  localparam int unsigned TREE_LEVELS = tree_levels(FACTOR_W);
  localparam int unsigned N_BIN_MIN = 32;
  localparam int unsigned N_BIN_MAX = 16384;
  localparam int unsigned M_BIN_MAX = 16384;
  localparam int unsigned N_RS_MAX = 255;
  localparam int unsigned R_RS_MAX = 32;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_HEADER,
    ST_CHECK,
    ST_BODY,
    ST_DRAIN,
    ST_FINISH,
    ST_DONE
  } state_e;

  typedef enum logic [2:0] {
    SEC_COL_PTR,
    SEC_COL_ENT,
    SEC_ROW_PTR,
    SEC_ROW_ENT,
    SEC_RS,
    SEC_END
  } section_e;

  // ==========================================================================
  // Job state
  // ==========================================================================

  state_e                  state_r;
  state_e                  state_nxt;
  logic       [PROF_W-1:0] slot_r;
  logic       [EDGE_W-1:0] edge_base_r;
  logic       [ PTR_W-1:0] ptr_base_r;
  prof_kind_e              kind_r;
  logic       [      15:0] n_r;
  logic       [      15:0] k_r;
  logic       [      15:0] m_r;
  logic       [      16:0] e_r;
  logic                    bus_error_r;
  logic                    ecc_error_r;
  logic                    invalid_r;
  logic                    conflict_r;
  logic                    aborted_r;
  logic                    failed;

  assign failed = bus_error_r || ecc_error_r || invalid_r || conflict_r || aborted_r;

  // ==========================================================================
  // Read requests
  // ==========================================================================

  logic                       req_valid_r;
  logic [         ADDR_W-1:0] req_addr_r;
  logic [         OFFSET_W:0] next_low;
  logic [       OFFSET_W-1:0] next_low_r;
  logic                       next_carry_r;
  logic [ADDR_W-OFFSET_W-1:0] next_high_inc_r;
  logic [         ADDR_W-1:0] next_addr;
  logic [        BEATS_W-1:0] req_beats_r;
  logic [               17:0] beats_left_r;
  logic [               17:0] beats_asked_r;
  logic [               17:0] beats_seen_r;
  logic                       beat_take;
  logic                       header_ask;
  logic                       body_start;
  logic [               17:0] body_beats;
  logic [               17:0] body_beats_r;
  logic [        BEATS_W-1:0] chunk_beats;
  logic                       chunk_issue;

  assign chunk_issue = !req_valid_r && (beats_left_r != '0) && (state_r == ST_BODY) && !failed;
  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req.addr = req_addr_r;
  assign o_rd_req.beats = req_beats_r;
  assign chunk_beats      = (beats_left_r > 18'(CHUNK_BEATS)) ? BEATS_W'(CHUNK_BEATS) :
      BEATS_W'(beats_left_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r   <= 1'b0;
      beats_left_r  <= '0;
      beats_asked_r <= '0;
    end else begin
      if (header_ask) begin
        req_valid_r   <= 1'b1;
        beats_left_r  <= '0;
        beats_asked_r <= 18'(HEADER_BEATS);
      end else if (body_start) begin
        beats_left_r <= body_beats_r;
      end else if (req_valid_r) begin
        if (i_rd_req_ready) begin
          req_valid_r <= 1'b0;
        end
      end else if (chunk_issue) begin
        req_valid_r   <= 1'b1;
        beats_left_r  <= beats_left_r - 18'(chunk_beats);
        beats_asked_r <= beats_asked_r + 18'(chunk_beats);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (header_ask) begin
      req_addr_r  <= i_load.image_addr;
      req_beats_r <= BEATS_W'(HEADER_BEATS);
    end else if (chunk_issue) begin
      req_addr_r  <= next_addr;
      req_beats_r <= chunk_beats;
    end
  end

  // Next chunk address, summed while the request waits, because a request is
  // valid for at least one cycle before the next can issue. The bits below
  // the request length, their carry and the increment of the bits above are
  // registered apart, and the carry selects the upper bits at the issue.
  // With the increment behind the carry in one cycle, synthesis built the
  // two as one carry chain.
  assign next_low = (OFFSET_W + 1)'(req_addr_r[OFFSET_W-1:0]) +
      (OFFSET_W + 1)'({req_beats_r, 4'b0});

  always_ff @(posedge i_clk) begin
    if (req_valid_r) begin
      next_low_r      <= next_low[OFFSET_W-1:0];
      next_carry_r    <= next_low[OFFSET_W];
      next_high_inc_r <= req_addr_r[ADDR_W-1:OFFSET_W] + (ADDR_W - OFFSET_W)'(1);
    end
  end

  assign next_addr = {next_carry_r ? next_high_inc_r : req_addr_r[ADDR_W-1:OFFSET_W], next_low_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_seen_r <= '0;
    end else if (header_ask) begin
      beats_seen_r <= '0;
    end else if (beat_take) begin
      beats_seen_r <= beats_seen_r + 18'(1);
    end
  end

  // ==========================================================================
  // Header
  // ==========================================================================

  logic [16:0] edge_words;
  logic [17:0] edge_end;
  logic [16:0] ptr_words;
  logic [17:0] ptr_end;
  logic [15:0] rs_r;
  logic [15:0] rs_half;
  logic        header_bad;
  logic        range_bad;
  logic [ 4:0] rs_row_beats;
  logic [15:0] bin_col_beats;
  logic [15:0] bin_row_beats;
  logic [15:0] bin_ent_beats;

  assign rs_r          = n_r - k_r;
  assign rs_half       = (n_r + 16'd1) >> 1;
  assign rs_row_beats  = 5'((n_r + 16'd15) >> 4);
  assign bin_col_beats = (n_r + 16'd4) >> 2;
  assign bin_row_beats = (m_r + 16'd4) >> 2;
  assign bin_ent_beats = 16'((e_r + 17'd7) >> 3);

  always_comb begin
    if (kind_r == KIND_RS) begin
      edge_words = 17'(rs_r[5:0]) * 17'(rs_half[7:0]);
      ptr_words  = '0;
      body_beats = 18'(rs_r[5:0]) * 18'(rs_row_beats);
    end else begin
      edge_words = e_r;
      ptr_words = 17'(n_r) + 17'(m_r) + 17'd2;
      body_beats = 18'(bin_col_beats) + 18'(bin_ent_beats) + 18'(bin_row_beats) +
          18'(bin_ent_beats);
    end
  end

  assign edge_end = 18'(edge_base_r) + 18'(edge_words);
  assign ptr_end  = 18'(ptr_base_r) + 18'(ptr_words);

  always_comb begin
    case (kind_r)
      KIND_BINARY:
      header_bad = (n_r < 16'(N_BIN_MIN)) || (n_r > 16'(N_BIN_MAX)) || (k_r == '0) ||
          (k_r >= n_r) || (m_r == '0) || (m_r > 16'(M_BIN_MAX)) || (e_r == '0) ||
          (e_r > 17'(EDGE_MAX));
      KIND_RS:
      header_bad = (n_r > 16'(N_RS_MAX)) || (k_r == '0) || (k_r >= n_r) ||
          (rs_r > 16'(R_RS_MAX)) || (m_r != rs_r);
      default: header_bad = 1'b1;
    endcase
  end

  assign range_bad = (edge_end > 18'(EDGES)) || (ptr_end > 18'(PTRS));

  // The header words are held from the first header beat on, and the check
  // state comes at least two cycles later, so the checks are registered to
  // keep the size product and compares out of the body start. The last items
  // of an RS row and of an entry section are registered the same way, which
  // keeps their carry chains out of the edge RAM requests.
  logic [16:0] edge_words_r;
  logic [17:0] edge_end_r;
  logic [16:0] ptr_words_r;
  logic [17:0] ptr_end_r;
  logic        header_bad_r;
  logic        range_bad_r;
  logic [16:0] rs_last_r;
  logic [16:0] ent_last_r;

  always_ff @(posedge i_clk) begin
    edge_words_r <= edge_words;
    edge_end_r   <= edge_end;
    ptr_words_r  <= ptr_words;
    ptr_end_r    <= ptr_end;
    body_beats_r <= body_beats;
    header_bad_r <= header_bad;
    range_bad_r  <= range_bad;
    rs_last_r    <= 17'(rs_half) - 17'd1;
    ent_last_r   <= e_r - 17'd1;
  end

  // ==========================================================================
  // Reserved ranges of the other slots
  // ==========================================================================

  // The range ends of the other slots are registered. A slot shape is
  // written only when this loader starts a body, many cycles before the
  // check of its next load, so the registered ends are current at every
  // check.
  logic [PROFILES-1:0][17:0] other_edge_end;
  logic [PROFILES-1:0][17:0] other_ptr_end;
  logic [PROFILES-1:0][16:0] other_ptr_words;
  logic [PROFILES-1:0]       other_ptr_any;
  logic [PROFILES-1:0][17:0] other_edge_end_r;
  logic [PROFILES-1:0][17:0] other_ptr_end_r;
  logic [PROFILES-1:0]       other_ptr_any_r;
  logic [PROFILES-1:0]       overlap;

  always_comb begin
    for (int unsigned slot = 0; slot < PROFILES; slot++) begin
      other_ptr_words[slot] = (i_prof[slot].kind == KIND_BINARY) ?
          17'(i_prof[slot].n) + 17'(i_prof[slot].m) + 17'd2 : '0;
      other_edge_end[slot] = 18'(i_prof[slot].edge_base) + 18'(i_prof[slot].edges);
      other_ptr_end[slot] = 18'(i_prof[slot].ptr_base) + 18'(other_ptr_words[slot]);
      other_ptr_any[slot] = (other_ptr_words[slot] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < PROFILES; slot++) begin
      other_edge_end_r[slot] <= other_edge_end[slot];
      other_ptr_end_r[slot]  <= other_ptr_end[slot];
      other_ptr_any_r[slot]  <= other_ptr_any[slot];
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < PROFILES; slot++) begin
      logic reserved;
      reserved = (i_prof[slot].valid || i_slot_busy[slot]) && (PROF_W'(slot) != slot_r);
      overlap[slot] = reserved && (
          ((edge_words_r != '0) && (i_prof[slot].edges != '0) &&
           (18'(edge_base_r) < other_edge_end_r[slot]) &&
           (18'(i_prof[slot].edge_base) < edge_end_r)) ||
          ((ptr_words_r != '0) && other_ptr_any_r[slot] &&
           (18'(ptr_base_r) < other_ptr_end_r[slot]) &&
           (18'(i_prof[slot].ptr_base) < ptr_end_r)));
    end
  end

  // ==========================================================================
  // Body parse
  // ==========================================================================

  // The pointers just written are read back in order, so that every entry is
  // paired with the variable or check of its list
  logic                           bound_read;
  logic     [    PTR_W-1:0]       bound_addr;
  logic     [         16:0]       bound_next_r;
  logic     [  BOUND_PTR:0]       bound_pending_r;
  logic     [          1:0]       bound_rd_r;
  logic     [   BOUNDS-1:0][16:0] bound_mem_r;
  logic     [BOUND_PTR-1:0]       bound_wr_ptr_r;
  logic     [BOUND_PTR-1:0]       bound_rd_ptr_r;
  logic     [  BOUND_PTR:0]       bound_count_r;
  logic     [         16:0]       bound_last;
  logic                           bound_pop;
  logic                           bound_flush;

  logic     [          1:0]       bound_live_r;

  section_e                       section_r;
  logic                           beat_valid_r;
  logic     [   DATA_W-1:0]       beat_r;
  logic     [   LANE_W-1:0]       lane_r;
  logic     [         16:0]       item_r;
  logic     [   EDGE_W-1:0]       rs_base_r;
  logic     [         16:0]       prev_ptr_r;
  logic     [         16:0]       cursor_r;
  logic                           is_ptr;
  logic                           is_ent;
  logic     [         16:0]       last_item;
  logic     [         16:0]       ptr_value;
  logic     [   EDGE_W-1:0]       entry;
  logic     [   LANE_W-1:0]       last_lane;
  logic                           lane_live;
  logic                           lane_step;
  logic                           lane_done;
  logic                           section_done;
  logic                           bound_hit;
  logic                           bound_wait;
  logic                           ram_gnt;
  logic                           beat_end;

  assign is_ptr = (section_r == SEC_COL_PTR) || (section_r == SEC_ROW_PTR);
  assign is_ent = (section_r == SEC_COL_ENT) || (section_r == SEC_ROW_ENT);
  assign last_item = (section_r == SEC_COL_PTR) ? 17'(n_r) :
                     (section_r == SEC_ROW_PTR) ? 17'(m_r) :
                     (section_r == SEC_RS) ? rs_last_r : ent_last_r;
  assign last_lane = is_ptr ? LANE_W'(3) : LANE_W'(7);
  assign ptr_value = beat_r[32*lane_r[1:0]+:17];
  assign entry = beat_r[16*lane_r+:16];

  // Lanes past the end of a list section, or of an RS row, hold padding
  assign lane_live = (item_r <= last_item);

  // Entry lanes wait while the list boundary is unknown or equal to the entry
  always_comb begin
    unique case (section_r)
      SEC_COL_PTR, SEC_ROW_PTR: ram_gnt = i_ptr_gnt;
      SEC_COL_ENT, SEC_RS:      ram_gnt = i_col_gnt;
      default:                  ram_gnt = i_row_gnt;
    endcase
  end

  assign lane_step = beat_valid_r && (state_r == ST_BODY) &&
      (!lane_live || (!bound_hit && !bound_wait && ram_gnt));
  assign beat_end  = (lane_r == last_lane) || (section_r == SEC_RS && lane_live &&
      item_r == last_item);
  assign lane_done = lane_step && beat_end;
  assign section_done = lane_done && ((section_r == SEC_RS) ?
      (beats_seen_r == beats_asked_r) && (beats_left_r == '0) && !req_valid_r :
      (!lane_live || (item_r == last_item)));

  assign o_ptr_req = (beat_valid_r && (state_r == ST_BODY) && is_ptr && lane_live) || bound_read;
  assign o_ptr_we = !bound_read;
  assign o_ptr_addr  = bound_read ? bound_addr :
      ptr_base_r + PTR_W'(item_r) + ((section_r == SEC_ROW_PTR) ? PTR_W'(n_r) + PTR_W'(1) : '0);
  assign o_ptr_wdata = ptr_value;

  assign o_col_req    = beat_valid_r && (state_r == ST_BODY) && lane_live && !bound_hit &&
      !bound_wait && ((section_r == SEC_COL_ENT) || (section_r == SEC_RS));
  assign o_row_req    = beat_valid_r && (state_r == ST_BODY) && lane_live && !bound_hit &&
      !bound_wait && (section_r == SEC_ROW_ENT);
  assign o_edge_addr  = (section_r == SEC_RS) ? rs_base_r + EDGE_W'(item_r) :
      edge_base_r + EDGE_W'(item_r);
  assign o_edge_wdata = entry;

  // Accept a beat when none is held or the held one finishes
  assign o_rd_rsp_ready = (state_r == ST_HEADER) || (state_r == ST_DRAIN) ||
      ((state_r == ST_BODY) && (!beat_valid_r || lane_done) && (section_r != SEC_END));
  assign beat_take = i_rd_rsp_valid && o_rd_rsp_ready;

  // ==========================================================================
  // List boundaries for the sums
  // ==========================================================================

  assign bound_last = (section_r == SEC_COL_ENT) ? 17'(n_r) : 17'(m_r);
  assign bound_read = is_ent && (state_r == ST_BODY) && (bound_next_r <= bound_last) &&
      (bound_pending_r < (BOUND_PTR + 1)'(BOUNDS));
  assign bound_addr = ptr_base_r + PTR_W'(bound_next_r) +
      ((section_r == SEC_ROW_ENT) ? PTR_W'(n_r) + PTR_W'(1) : '0);

  assign bound_hit  = is_ent && lane_live && (bound_count_r != '0) && (cursor_r < bound_last) &&
      (bound_mem_r[bound_rd_ptr_r] == item_r);
  assign bound_wait = is_ent && lane_live && (bound_count_r == '0) && (cursor_r < bound_last);
  assign bound_pop = bound_hit;
  assign bound_flush = section_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_pending_r <= '0;
      bound_rd_r      <= '0;
      bound_live_r    <= '0;
      bound_wr_ptr_r  <= '0;
      bound_rd_ptr_r  <= '0;
      bound_count_r   <= '0;
    end else begin
      bound_rd_r   <= {bound_rd_r[0], bound_read && i_ptr_gnt};
      // Reads still in flight at the end of a section are dropped
      bound_live_r <= bound_flush ? '0 : {bound_live_r[0], bound_read && i_ptr_gnt};
      if (bound_flush) begin
        bound_pending_r <= '0;
        bound_wr_ptr_r  <= '0;
        bound_rd_ptr_r  <= '0;
        bound_count_r   <= '0;
      end else begin
        bound_pending_r <= bound_pending_r + (BOUND_PTR + 1)'(bound_read && i_ptr_gnt) -
            (BOUND_PTR + 1)'(bound_pop);
        bound_wr_ptr_r <= bound_wr_ptr_r + BOUND_PTR'(bound_live_r[1]);
        bound_rd_ptr_r <= bound_rd_ptr_r + BOUND_PTR'(bound_pop);
        bound_count_r <= bound_count_r + (BOUND_PTR + 1)'(bound_live_r[1]) -
            (BOUND_PTR + 1)'(bound_pop);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bound_live_r[1]) begin
      bound_mem_r[bound_wr_ptr_r] <= i_ptr_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (body_start || bound_flush) begin
      bound_next_r <= 17'd1;
    end else if (bound_read && i_ptr_gnt) begin
      bound_next_r <= bound_next_r + 17'd1;
    end
  end

  // ==========================================================================
  // Section walk and checks
  // ==========================================================================

  logic ptr_bad;
  logic ent_bad;

  assign ptr_bad = ((item_r == '0) && (ptr_value != '0)) || (ptr_value < prev_ptr_r) ||
      ((item_r == last_item) && (ptr_value != e_r));
  assign ent_bad = (section_r == SEC_COL_ENT) ? (17'(entry) >= 17'(m_r)) : (17'(entry) >= 17'(n_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      section_r    <= SEC_END;
    end else begin
      if (beat_take && (state_r == ST_BODY)) begin
        beat_valid_r <= 1'b1;
      end else if (lane_done || (state_r != ST_BODY)) begin
        beat_valid_r <= 1'b0;
      end

      if (body_start) begin
        section_r <= (kind_r == KIND_RS) ? SEC_RS : SEC_COL_PTR;
      end else if (section_done) begin
        unique case (section_r)
          SEC_COL_PTR: section_r <= SEC_COL_ENT;
          SEC_COL_ENT: section_r <= SEC_ROW_PTR;
          SEC_ROW_PTR: section_r <= SEC_ROW_ENT;
          default:     section_r <= SEC_END;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      beat_r <= i_rd_rsp.data;
    end

    if (body_start) begin
      lane_r     <= '0;
      item_r     <= '0;
      rs_base_r  <= edge_base_r;
      prev_ptr_r <= '0;
      cursor_r   <= '0;
    end else if (section_done) begin
      lane_r     <= '0;
      item_r     <= '0;
      prev_ptr_r <= '0;
      cursor_r   <= '0;
      if (section_r == SEC_RS) begin
        rs_base_r <= rs_base_r + rs_half;
      end
    end else if (bound_pop) begin
      cursor_r <= cursor_r + 17'd1;
    end else if (lane_step) begin
      lane_r <= lane_done ? '0 : lane_r + LANE_W'(1);
      if (section_r == SEC_RS && lane_done) begin
        if (item_r >= last_item) begin
          item_r    <= '0;
          rs_base_r <= rs_base_r + rs_half;
        end else begin
          item_r <= item_r + 17'd1;
        end
      end else begin
        item_r <= item_r + 17'd1;
      end
      if (is_ptr && lane_live) begin
        prev_ptr_r <= ptr_value;
      end
    end
  end

  // ==========================================================================
  // Edge sums of both orders
  // ==========================================================================

  logic                            pair_valid_r;
  logic                            pair_row_r;
  logic [        15:0]             pair_var_r;
  logic [        16:0]             pair_chk_r;
  logic [FACTOR_W-1:0]             pair_var_inc_r;
  logic [FACTOR_W-1:0]             pair_chk_inc_r;
  logic                            part_valid_r;
  logic                            part_row_r;
  logic [   SUM_W-1:0]             part_term1_r;
  logic [   SUM_W-1:0]             part_sum_r;
  logic [   SUM_W-1:0]             part_carry_r;
  logic                            term_valid_r;
  logic                            term_row_r;
  logic [   SUM_W-1:0]             term1_r;
  logic [   SUM_W-1:0]             term2_r;
  logic                            carry_valid_r;
  logic [    SUMS-1:0][ SUM_W-1:0] sum_add;
  logic [    SUMS-1:0][HALF_W-1:0] sum_low_r;
  logic [    SUMS-1:0][HALF_W-1:0] sum_high_r;
  logic [    SUMS-1:0]             sum_carry_r;
  logic                            sums_busy;
  logic                            sums_differ;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r  <= 1'b0;
      part_valid_r  <= 1'b0;
      term_valid_r  <= 1'b0;
      carry_valid_r <= 1'b0;
    end else begin
      pair_valid_r  <= lane_step && is_ent && lane_live;
      part_valid_r  <= pair_valid_r;
      term_valid_r  <= part_valid_r;
      carry_valid_r <= term_valid_r;
    end
  end

  // The product of the second term is taken over two stages. The first
  // reduces the rows of the product to a sum and a carry word by 3:2
  // compressors, with no carry chain, and the second adds the two words.
  // A multiply in one stage was built by synthesis as a slow array that
  // kept too little margin.

  // Rows past those left at a level are tied to zero and never read
  // verilator lint_off UNUSEDSIGNAL
  logic [TREE_LEVELS:0][FACTOR_W-1:0][SUM_W-1:0] tree;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar r = 0; r < FACTOR_W; r++) begin : g_row
    assign tree[0][r] = (SUM_W'(pair_var_inc_r) << r) & {SUM_W{pair_chk_inc_r[r]}};
  end

  for (genvar l = 0; l < TREE_LEVELS; l++) begin : g_level
    localparam int unsigned IN = rows_left(FACTOR_W, l);
    localparam int unsigned OUT = rows_left(FACTOR_W, l + 1);
    localparam int unsigned GROUPS = IN / 3;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign tree[l+1][2*g] = tree[l][3*g] ^ tree[l][3*g+1] ^ tree[l][3*g+2];
      assign tree[l+1][2*g+1] = ((tree[l][3*g] & tree[l][3*g+1])
                                 | (tree[l][3*g] & tree[l][3*g+2])
                                 | (tree[l][3*g+1] & tree[l][3*g+2])) << 1;
    end

    for (genvar p = 3 * GROUPS; p < IN; p++) begin : g_pass
      assign tree[l+1][p-GROUPS] = tree[l][p];
    end

    for (genvar z = OUT; z < FACTOR_W; z++) begin : g_zero
      assign tree[l+1][z] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    pair_row_r <= (section_r == SEC_ROW_ENT);
    pair_var_r <= 16'((section_r == SEC_ROW_ENT) ? 17'(entry) : cursor_r);
    pair_chk_r <= (section_r == SEC_ROW_ENT) ? cursor_r : 17'(entry);
    pair_var_inc_r <= ((section_r == SEC_ROW_ENT) ? 17'(entry) : cursor_r) + 17'd1;
    pair_chk_inc_r <= ((section_r == SEC_ROW_ENT) ? cursor_r : 17'(entry)) + 17'd1;

    part_row_r <= pair_row_r;
    part_term1_r <= {pair_var_r, 16'b0} + SUM_W'(pair_chk_r);
    part_sum_r <= tree[TREE_LEVELS][0];
    part_carry_r <= tree[TREE_LEVELS][1];

    term_row_r <= part_row_r;
    term1_r <= part_term1_r;
    term2_r <= part_sum_r + part_carry_r;
  end

  always_comb begin
    sum_add = '0;
    if (term_valid_r && !term_row_r) begin
      sum_add[SUM_COL1] = term1_r;
      sum_add[SUM_COL2] = term2_r;
    end
    if (term_valid_r && term_row_r) begin
      sum_add[SUM_ROW1] = term1_r;
      sum_add[SUM_ROW2] = term2_r;
    end
  end

  // Each sum is held as two halves with the carry between them registered,
  // so that no adder is wider than a half. The carry of the last term enters
  // the high half one cycle later, and the sums are compared only after that.
  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < SUMS; index++) begin
      if (body_start) begin
        sum_low_r[index]   <= '0;
        sum_high_r[index]  <= '0;
        sum_carry_r[index] <= 1'b0;
      end else begin
        {sum_carry_r[index], sum_low_r[index]} <= (HALF_W + 1)'(sum_low_r[index]) +
            (HALF_W + 1)'(sum_add[index][HALF_W-1:0]);
        sum_high_r[index] <= sum_high_r[index] + sum_add[index][SUM_W-1:HALF_W] +
            HALF_W'(sum_carry_r[index]);
      end
    end
  end

  assign sums_busy = pair_valid_r || part_valid_r || term_valid_r || carry_valid_r;
  assign sums_differ =
      ({sum_high_r[SUM_COL1], sum_low_r[SUM_COL1]} != {sum_high_r[SUM_ROW1], sum_low_r[SUM_ROW1]}) ||
      ({sum_high_r[SUM_COL2], sum_low_r[SUM_COL2]} != {sum_high_r[SUM_ROW2], sum_low_r[SUM_ROW2]});

  // ==========================================================================
  // Profile identity
  // ==========================================================================

  // Every beat taken, header and body, is registered and then folded into
  // the CRC in the next cycle, so the CRC network hangs off its own flops
  // and stays off the read response and body parse paths.
  logic               ident_valid_r;
  logic [ DATA_W-1:0] ident_beat_r;
  logic [IDENT_W-1:0] ident_r;
  logic [IDENT_W-1:0] ident_next;

  pen_xeng_crc128 u_ident_crc (
      .i_crc (ident_r),
      .i_data(ident_beat_r),
      .o_crc (ident_next)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ident_valid_r <= 1'b0;
      ident_r       <= '1;
    end else begin
      ident_valid_r <= beat_take;
      if (header_ask) begin
        ident_r <= '1;
      end else if (ident_valid_r) begin
        ident_r <= ident_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      ident_beat_r <= i_rd_rsp.data;
    end
  end

  // ==========================================================================
  // Job sequence
  // ==========================================================================

  logic     drained;
  outcome_e outcome;

  assign drained = (beats_seen_r == beats_asked_r) && !req_valid_r;

  assign o_load_ready = (state_r == ST_IDLE);
  assign header_ask = i_load_valid && o_load_ready;
  assign body_start = (state_r == ST_CHECK) && !header_bad_r && !range_bad_r && !(|overlap) &&
      !failed;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE:   if (header_ask) state_nxt = ST_HEADER;
      ST_HEADER:
      if (drained && !req_valid_r && (beats_seen_r == 18'(HEADER_BEATS))) begin
        state_nxt = ST_CHECK;
      end
      ST_CHECK:  state_nxt = body_start ? ST_BODY : ST_DONE;
      ST_BODY: begin
        if (failed) begin
          state_nxt = ST_DRAIN;
        end else if (section_r == SEC_END) begin
          state_nxt = ST_FINISH;
        end
      end
      ST_DRAIN:  if (drained) state_nxt = ST_DONE;
      ST_FINISH: if (!sums_busy) state_nxt = ST_DONE;
      default:   state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (header_ask) begin
      slot_r      <= i_load.slot;
      edge_base_r <= i_load.edge_base;
      ptr_base_r  <= i_load.ptr_base;
      bus_error_r <= 1'b0;
      ecc_error_r <= 1'b0;
      invalid_r   <= 1'b0;
      conflict_r  <= 1'b0;
      aborted_r   <= 1'b0;
    end else begin
      if (i_abort && (state_r != ST_IDLE) && (state_r != ST_DONE)) begin
        aborted_r <= 1'b1;
      end
      if (beat_take && i_rd_rsp.bus_error) begin
        bus_error_r <= 1'b1;
      end
      if (beat_take && (state_r == ST_HEADER) && (beats_seen_r == '0)) begin
        kind_r <= prof_kind_e'(i_rd_rsp.data[7:0]);
        n_r    <= i_rd_rsp.data[47:32];
        k_r    <= i_rd_rsp.data[63:48];
        m_r    <= i_rd_rsp.data[79:64];
        e_r    <= i_rd_rsp.data[112:96];
      end
      if (state_r == ST_CHECK) begin
        invalid_r  <= header_bad_r || range_bad_r;
        conflict_r <= !header_bad_r && !range_bad_r && (|overlap);
      end
      if ((bound_rd_r[1] && i_ptr_ue) || (beat_take && i_rd_rsp.ecc_error)) begin
        ecc_error_r <= 1'b1;
      end
      if (lane_step && lane_live && ((is_ptr && ptr_bad) || (is_ent && ent_bad))) begin
        invalid_r <= 1'b1;
      end
      if ((state_r == ST_FINISH) && !sums_busy && (kind_r == KIND_BINARY) && sums_differ) begin
        invalid_r <= 1'b1;
      end
    end
  end

  always_comb begin
    if (aborted_r) begin
      outcome = OUT_ABORTED;
    end else if (bus_error_r) begin
      outcome = OUT_BUS_ERROR;
    end else if (ecc_error_r) begin
      outcome = OUT_ECC_ERROR;
    end else if (conflict_r) begin
      outcome = OUT_POOL_CONFLICT;
    end else if (invalid_r) begin
      outcome = OUT_PROFILE_INVAL;
    end else begin
      outcome = OUT_COMPLETE;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_load_done    = (state_r == ST_DONE);
  assign o_load_outcome = outcome;
  assign o_slot_start   = header_ask;
  assign o_slot_shape   = body_start;
  assign o_slot_ready   = o_load_done && (outcome == OUT_COMPLETE);
  assign o_slot         = header_ask ? i_load.slot : slot_r;

  always_comb begin
    o_slot_info           = '0;
    o_slot_info.valid     = 1'b0;
    o_slot_info.kind      = kind_r;
    o_slot_info.n         = CNT_W'(n_r);
    o_slot_info.k         = CNT_W'(k_r);
    o_slot_info.m         = CNT_W'(m_r);
    o_slot_info.edges     = edge_words_r;
    o_slot_info.edge_base = edge_base_r;
    o_slot_info.ptr_base  = ptr_base_r;
    o_slot_info.identity  = ident_r;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_next_addr_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chunk_issue |-> (next_addr == req_addr_r + ADDR_W'({req_beats_r, 4'b0})));

  a_check_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_CHECK) |-> (header_bad_r == header_bad) && (range_bad_r == range_bad) &&
      (body_beats_r == body_beats) && (edge_end_r == edge_end) && (ptr_end_r == ptr_end));

  a_other_ends_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_CHECK) |-> (other_edge_end_r == other_edge_end) &&
      (other_ptr_end_r == other_ptr_end) && (other_ptr_any_r == other_ptr_any));

  a_last_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_BODY) |-> (rs_last_r == 17'(rs_half) - 17'd1) && (ent_last_r == e_r - 17'd1));

  a_no_beat_unasked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take |-> (beats_seen_r < beats_asked_r));

  a_bound_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ptr_rvalid == bound_rd_r[1]);

  a_bound_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bound_live_r[1] |-> (bound_count_r < (BOUND_PTR + 1)'(BOUNDS)) || bound_flush);

  // The compressed product against the whole one
  logic [SUM_W-1:0] product_whole;

  assign product_whole = SUM_W'(SUM_W'(pair_var_inc_r) * SUM_W'(pair_chk_inc_r));

  a_term2_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_valid_r |=> (part_sum_r + part_carry_r) == $past(
      product_whole
  ));

  a_sums_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_FINISH) && !sums_busy |-> (sum_carry_r == '0));

  // The last beat is folded long before the load completes, and no beat is
  // pending when the next load presets the CRC
  a_ident_folded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_load_done || header_ask) |-> !ident_valid_r);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_done |=> !o_load_done);

endmodule
