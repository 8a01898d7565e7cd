// ============================================================================
// pen_peel_cursor.sv : inactivation cursor and inactive column numbering
// ============================================================================

module pen_peel_cursor
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // search
    input  logic                i_scan,
    input  logic    [CNT_W-1:0] i_n,
    output logic                o_read,
    output logic    [IDX_W-1:0] o_read_index,
    input  vstate_t             i_word,
    input  logic                i_word_ecc,
    output logic                o_hit,
    output logic                o_busy,
    output logic                o_ecc_err,

    // inactivation of the variable found
    input  logic                     i_take,
    input  logic       [    REC_W:0] i_rec_len,
    output logic       [  IDX_W-1:0] o_var,
    output vstate_t                  o_state,
    output inact_cmd_t               o_unit,
    output logic       [INACT_W-1:0] o_inact,
    output logic       [    REC_W:0] o_rec_first,
    output logic                     o_col_valid,
    output logic       [  COL_W-1:0] o_col,
    output logic       [  IDX_W-1:0] o_col_var
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic       [  CNT_W-1:0] cur_index_r;
  logic       [  CNT_W-1:0] cur_index_nxt;
  logic                     cur_read;
  logic                     cur_s1_r;
  logic                     cur_s2_r;
  logic       [  IDX_W-1:0] cur_s1_index_r;
  logic       [  IDX_W-1:0] cur_s2_index_r;
  vstate_t                  cur_word;
  logic                     cur_hit;
  logic                     hit_r;
  logic                     hit_nxt;
  logic       [  IDX_W-1:0] hit_index_r;
  vstate_t                  hit_state_r;
  inact_cmd_t               unit_cmd;
  vstate_t                  inact_state;
  logic       [INACT_W-1:0] inact_r;
  logic       [INACT_W-1:0] inact_nxt;
  logic       [    REC_W:0] rec_first_r;
  logic       [    REC_W:0] rec_first_nxt;
  logic                     col_valid_r;
  logic       [  COL_W-1:0] col_r;
  logic       [  IDX_W-1:0] col_var_r;

  // ==========================================================================
  // Cursor
  // ==========================================================================


  // The cursor only moves forward: every variable below it is received,
  // resolved or inactive for the rest of the phase. Reads run one a cycle,
  // and the one or two issued past a hit are dropped and read again later.
  assign cur_read = i_scan && !hit_r && (cur_index_r != i_n);
  assign cur_word = i_word;
  assign cur_hit = cur_s2_r && !hit_r && !i_word_ecc && cur_word.erased && !cur_word.resolved
                   && !cur_word.inactive;

  always_comb begin
    cur_index_nxt = cur_index_r;
    hit_nxt       = hit_r;
    if (i_flush) begin
      cur_index_nxt = '0;
      hit_nxt       = 1'b0;
    end else if (cur_hit) begin
      cur_index_nxt = CNT_W'(cur_s2_index_r) + 1'b1;
      hit_nxt       = 1'b1;
    end else begin
      if (cur_read) begin
        cur_index_nxt = cur_index_r + 1'b1;
      end
      if (i_take) begin
        hit_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_index_r <= '0;
      hit_r       <= 1'b0;
      cur_s1_r    <= 1'b0;
      cur_s2_r    <= 1'b0;
    end else begin
      cur_index_r <= cur_index_nxt;
      hit_r       <= hit_nxt;
      cur_s1_r    <= cur_read;
      cur_s2_r    <= cur_s1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cur_s1_index_r <= IDX_W'(cur_index_r);
    cur_s2_index_r <= cur_s1_index_r;
    if (cur_hit) begin
      hit_index_r <= cur_s2_index_r;
      hit_state_r <= cur_word;
    end
  end

  // ==========================================================================
  // Inactivation
  // ==========================================================================

  // The inactive variable takes column inact_r. Its unit vector, its
  // registration in pen_dense and its column lookup leave together.

  always_comb begin
    unit_cmd             = '0;
    unit_cmd.op          = INACT_UNIT;
    unit_cmd.ordinal     = IORD_W'(hit_state_r.ordinal);
    unit_cmd.column      = COL_W'(inact_r);
    unit_cmd.tag         = hit_index_r;
    inact_state          = hit_state_r;
    inact_state.inactive = 1'b1;
    inact_state.zero_vec = 1'b0;
  end

  always_comb begin
    inact_nxt     = inact_r;
    rec_first_nxt = rec_first_r;
    if (i_flush) begin
      inact_nxt     = '0;
      rec_first_nxt = '0;
    end else if (i_take) begin
      inact_nxt = inact_r + 1'b1;
      if (inact_r == '0) begin
        rec_first_nxt = i_rec_len;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inact_r     <= '0;
      rec_first_r <= '0;
      col_valid_r <= 1'b0;
    end else begin
      inact_r     <= inact_nxt;
      rec_first_r <= rec_first_nxt;
      col_valid_r <= i_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      col_r     <= COL_W'(inact_r);
      col_var_r <= hit_index_r;
    end
  end

  assign o_col_valid  = col_valid_r && i_rst_n;
  assign o_col        = col_r;
  assign o_col_var    = col_var_r;

  assign o_read       = cur_read;
  assign o_read_index = IDX_W'(cur_index_r);
  assign o_hit        = hit_r;
  assign o_busy       = cur_s1_r || cur_s2_r;
  assign o_ecc_err    = cur_s2_r && i_word_ecc;
  assign o_var        = hit_index_r;
  assign o_state      = inact_state;
  assign o_unit       = unit_cmd;
  assign o_inact      = inact_r;
  assign o_rec_first  = rec_first_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_found_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_scan && !hit_r && !cur_s1_r && !cur_s2_r |-> cur_index_r != i_n);

  a_take_after_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> hit_r && !o_busy);

  a_inact_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> inact_r < INACT_W'(INACT_MAX));

endmodule
