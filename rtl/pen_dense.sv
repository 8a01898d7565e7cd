// ============================================================================
// pen_dense.sv : GF(2) Gauss-Jordan elimination over inactive columns
// ============================================================================

module pen_dense
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // phase
    input logic i_start,

    // inactive column registration
    input logic             i_col_valid,
    input logic [COL_W-1:0] i_col,
    input logic [IDX_W-1:0] i_col_var,

    // leftover rows
    input  logic                 i_row_valid,
    input  gf2_vec_t             i_row,
    input  logic     [IDX_W-1:0] i_row_check,
    output logic                 o_row_ready,

    // determinacy tests
    input  logic                    i_test_valid,
    input  gf2_vec_t                i_test_vec,
    input  logic        [IDX_W-1:0] i_test_tag,
    output logic                    o_test_ready,
    output logic                    o_test_valid,
    output dense_test_t             o_test,

    // status
    output logic [INACT_W-1:0] o_rank,
    output logic               o_idle,

    // label array entries of pen_inact
    input logic               i_lab_valid,
    input logic [  COL_W-1:0] i_lab_col,
    input logic [LABEL_W-1:0] i_lab,

    // result query
    input  logic                    i_dq_valid,
    input  logic        [COL_W-1:0] i_dq_index,
    output logic                    o_dq_rsp_valid,
    output dense_info_t             o_dq_rsp
);

  localparam int unsigned COLS = INACT_MAX;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // column registration
  logic        [INACT_W-1:0]              cols_r;
  logic        [INACT_W-1:0]              cols_nxt;
  logic        [   COLS-1:0][  IDX_W-1:0] col_var_r;
  gf2_vec_t                               col_mask;

  // pivot rows, transforms and sources
  logic        [   COLS-1:0]              pivot_r;
  logic        [   COLS-1:0]              pivot_nxt;
  gf2_vec_t    [   COLS-1:0]              prow_r;
  gf2_vec_t    [   COLS-1:0]              ptrans_r;
  logic        [   COLS-1:0][  IDX_W-1:0] src_check_r;
  logic        [INACT_W-1:0]              rank_r;
  logic        [INACT_W-1:0]              rank_nxt;

  // row pipeline
  logic                                   row_take;
  logic                                   row_in_valid_r;
  gf2_vec_t                               row_in_r;
  logic        [  IDX_W-1:0]              row_in_check_r;
  logic                                   row_reduce;
  logic                                   red_valid_r;
  gf2_vec_t                               red_row_r;
  gf2_vec_t                               red_trans_r;
  logic        [  IDX_W-1:0]              red_check_r;

  // reduction trees
  gf2_vec_t                               tree_in;
  logic        [   COLS-1:0]              tree_select;
  gf2_vec_t                               tree_row;
  gf2_vec_t                               tree_trans;
  gf2_vec_t    [ 2*COLS-1:1]              row_node;
  gf2_vec_t    [ 2*COLS-1:1]              trans_node;
  gf2_vec_t                               rank_unit;

  // insertion
  gf2_vec_t                               prefix;
  logic        [   COLS-1:0]              lowest;
  logic        [   COLS-1:0]              hit;
  logic                                   insert;

  // test pipeline
  logic                                   test_take;
  logic                                   test_in_valid_r;
  gf2_vec_t                               test_in_r;
  logic        [  IDX_W-1:0]              test_in_tag_r;
  logic                                   test_red_valid_r;
  gf2_vec_t                               test_red_r;
  logic                                   test_red_touch_r;
  logic        [  IDX_W-1:0]              test_red_tag_r;
  logic                                   test_out_valid_r;
  dense_test_t                            test_out_r;

  // transform selection of the query port and the label stream
  logic        [  COL_W-1:0]              sel_index;
  gf2_vec_t                               sel_trans;

  // source labels
  logic                                   lab_valid_r;
  gf2_vec_t                               lab_trans_r;
  logic        [LABEL_W-1:0]              lab_r;
  logic        [   COLS-1:0][LABEL_W-1:0] src_label_r;

  // query
  gf2_vec_t                               free_cols;
  logic                                   dq_pivot;
  logic                                   dq_valid_r;
  dense_info_t                            dq_rsp_r;

  // ==========================================================================
  // Column registration
  // ==========================================================================

  assign cols_nxt = (i_start ? '0 : cols_r) + INACT_W'(i_col_valid);

  always_comb begin
    for (int c = 0; c < COLS; c++) begin
      col_mask[c] = (INACT_W'(c) < cols_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_col_valid) begin
      col_var_r[i_col] <= i_col_var;
    end
  end

  // ==========================================================================
  // Row and test intake
  // ==========================================================================

  // The tree belongs to a held test first. A test is not taken while a row
  // waits for the tree, and a row being inserted is written before the test
  // reads, so a test sees every row taken in an earlier cycle.
  assign row_reduce = row_in_valid_r && !red_valid_r && !test_in_valid_r;
  assign o_row_ready = i_rst_n && (!row_in_valid_r || row_reduce);
  assign row_take = i_row_valid && o_row_ready;
  assign o_test_ready = i_rst_n && !row_in_valid_r;
  assign test_take = i_test_valid && o_test_ready;

  always_ff @(posedge i_clk) begin
    if (row_take) begin
      row_in_r       <= i_row;
      row_in_check_r <= i_row_check;
    end
    if (test_take) begin
      test_in_r     <= i_test_vec;
      test_in_tag_r <= i_test_tag;
    end
  end

  // ==========================================================================
  // Reduction trees
  // ==========================================================================

  assign tree_in = test_in_valid_r ? test_in_r : row_in_r;
  assign tree_select = pivot_r & tree_in;

  // The selected pivot rows and transforms are summed by binary trees, with
  // node k fed by nodes 2k and 2k + 1 and the leaves at COLS + c.
  for (genvar c = 0; c < COLS; c++) begin : g_leaf
    assign row_node[COLS+c]   = prow_r[c] & {COLS{tree_select[c]}};
    assign trans_node[COLS+c] = ptrans_r[c] & {COLS{tree_select[c]}};
  end

  for (genvar k = 1; k < COLS; k++) begin : g_node
    assign row_node[k]   = row_node[2*k] ^ row_node[2*k+1];
    assign trans_node[k] = trans_node[2*k] ^ trans_node[2*k+1];
  end

  always_comb begin
    rank_unit = '0;
    rank_unit[rank_r[COL_W-1:0]] = (rank_r < INACT_W'(COLS));
  end

  assign tree_row   = tree_in ^ row_node[1];
  assign tree_trans = rank_unit ^ trans_node[1];

  always_ff @(posedge i_clk) begin
    if (row_reduce) begin
      red_row_r   <= tree_row;
      red_trans_r <= tree_trans;
      red_check_r <= row_in_check_r;
    end
    if (test_in_valid_r) begin
      test_red_r       <= tree_row;
      test_red_tag_r   <= test_in_tag_r;
      test_red_touch_r <= (tree_select != '0);
    end
  end

  // ==========================================================================
  // Pivot insertion
  // ==========================================================================

  // lowest set bit by a log-depth prefix OR
  always_comb begin
    prefix = red_row_r;
    for (int span = 1; span < COLS; span = span * 2) begin
      prefix = prefix | (prefix << span);
    end
  end

  assign lowest = red_valid_r ? (red_row_r & ~(prefix << 1)) : '0;
  assign insert = red_valid_r && (red_row_r != '0);

  // back-substitution into pivot rows holding the new pivot column
  always_comb begin
    for (int c = 0; c < COLS; c++) begin
      hit[c] = pivot_r[c] && ((prow_r[c] & lowest) != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COLS; c++) begin
      if (lowest[c]) begin
        prow_r[c]   <= red_row_r;
        ptrans_r[c] <= red_trans_r;
      end else if (hit[c]) begin
        prow_r[c]   <= prow_r[c] ^ red_row_r;
        ptrans_r[c] <= ptrans_r[c] ^ red_trans_r;
      end
    end
    if (insert) begin
      src_check_r[rank_r[COL_W-1:0]] <= red_check_r;
    end
  end

  assign pivot_nxt = i_start ? '0 : (pivot_r | lowest);
  assign rank_nxt  = i_start ? '0 : (rank_r + INACT_W'(insert));

  // ==========================================================================
  // Control registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cols_r           <= '0;
      pivot_r          <= '0;
      rank_r           <= '0;
      row_in_valid_r   <= 1'b0;
      red_valid_r      <= 1'b0;
      test_in_valid_r  <= 1'b0;
      test_red_valid_r <= 1'b0;
      test_out_valid_r <= 1'b0;
      lab_valid_r      <= 1'b0;
      dq_valid_r       <= 1'b0;
    end else begin
      cols_r           <= cols_nxt;
      pivot_r          <= pivot_nxt;
      rank_r           <= rank_nxt;
      row_in_valid_r   <= row_take || (row_in_valid_r && !row_reduce);
      red_valid_r      <= row_reduce;
      test_in_valid_r  <= test_take;
      test_red_valid_r <= test_in_valid_r;
      test_out_valid_r <= test_red_valid_r;
      lab_valid_r      <= i_lab_valid;
      dq_valid_r       <= i_dq_valid;
    end
  end

  // ==========================================================================
  // Test results
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (test_red_valid_r) begin
      test_out_r.tag        <= test_red_tag_r;
      test_out_r.determined <= (test_red_r == '0);
      test_out_r.touched    <= test_red_touch_r;
    end
  end

  assign o_test_valid = test_out_valid_r;
  assign o_test = test_out_r;
  assign o_rank = rank_r;
  assign o_idle       = !row_in_valid_r && !red_valid_r && !test_in_valid_r
                        && !test_red_valid_r && !test_out_valid_r && !lab_valid_r;

  // ==========================================================================
  // Source labels
  // ==========================================================================

  // The label stream borrows the transform multiplexer of the query port to
  // keep the unit small. pen_peel queries only once the stream has ended, and
  // pen_sched only in the data phase, so the two never meet.
  assign sel_index = i_lab_valid ? i_lab_col : i_dq_index;
  assign sel_trans = ptrans_r[sel_index];

  // A column without pivot has no transform and adds nothing
  always_ff @(posedge i_clk) begin
    if (i_lab_valid) begin
      lab_trans_r <= pivot_r[i_lab_col] ? sel_trans : '0;
      lab_r       <= i_lab;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < COLS; s++) begin
      if (!i_rst_n || i_start) begin
        src_label_r[s] <= '0;
      end else if (lab_valid_r && lab_trans_r[s]) begin
        src_label_r[s] <= src_label_r[s] ^ lab_r;
      end
    end
  end

  // ==========================================================================
  // Result query
  // ==========================================================================

  assign free_cols = col_mask & ~pivot_r;
  assign dq_pivot  = pivot_r[i_dq_index];

  // Fields that belong to no registered column, pivot or source read as zero,
  // so stale flops of an earlier phase never reach the port.
  always_ff @(posedge i_clk) begin
    if (i_dq_valid) begin
      dq_rsp_r.pivot      <= dq_pivot;
      dq_rsp_r.determined <= dq_pivot && ((prow_r[i_dq_index] & free_cols) == '0);
      dq_rsp_r.var_index  <= col_mask[i_dq_index] ? col_var_r[i_dq_index] : '0;
      dq_rsp_r.transform  <= dq_pivot ? sel_trans : '0;
      dq_rsp_r.src_check  <= (INACT_W'(i_dq_index) < rank_r) ? src_check_r[i_dq_index] : '0;
      dq_rsp_r.src_label  <= (INACT_W'(i_dq_index) < rank_r) ? src_label_r[i_dq_index] : '0;
    end
  end

  assign o_dq_rsp_valid = dq_valid_r;
  assign o_dq_rsp       = dq_rsp_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // assertions and their helpers, never synthesized
  // verilator coverage_off
  logic     [INACT_W-1:0] pivot_count;
  logic     [   COLS-1:0] diagonal;
  logic     [   COLS-1:0] reduced;
  logic     [   COLS-1:0] in_columns;
  gf2_vec_t               below_rank;

  always_comb begin
    pivot_count = '0;
    for (int c = 0; c < COLS; c++) begin
      pivot_count   = pivot_count + INACT_W'(pivot_r[c]);
      diagonal[c]   = prow_r[c][c];
      reduced[c]    = (prow_r[c] & pivot_r) == (gf2_vec_t'(1) << c);
      in_columns[c] = (prow_r[c] & ~col_mask) == '0;
      below_rank[c] = (INACT_W'(c) < rank_r);
    end
  end

  a_row_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_valid && !o_row_ready |=> i_row_valid && $stable(
      i_row
  ) && $stable(
      i_row_check
  ));

  a_test_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_test_valid && !o_test_ready |=> i_test_valid && $stable(
      i_test_vec
  ) && $stable(
      i_test_tag
  ));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);

  a_col_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_col_valid |-> (INACT_W'(i_col) == (i_start ? '0 : cols_r)) && (cols_r < INACT_W'(COLS)));

  a_row_in_columns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_reduce |-> (row_in_r & ~col_mask) == '0);

  a_test_in_columns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_in_valid_r |-> (test_in_r & ~col_mask) == '0);

  a_one_tree_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(row_reduce && test_in_valid_r));

  a_rank_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rank_r <= INACT_W'(COLS));

  a_rank_is_pivots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pivot_count == rank_r);

  a_new_pivot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lowest & pivot_r) == '0);

  a_insert_below_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) insert |-> rank_r < INACT_W'(COLS));

  a_pivot_diagonal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (diagonal | ~pivot_r) == '1);

  a_reduced_echelon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (reduced | ~pivot_r) == '1);

  a_pivot_rows_in_columns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (in_columns | ~pivot_r) == '1);

  // label entries only once every row is in, never beside a query
  a_lab_rows_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lab_valid |-> !row_in_valid_r && !red_valid_r);

  a_lab_no_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_lab_valid && i_dq_valid));

  a_lab_sources :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lab_valid_r |-> (lab_trans_r & ~below_rank) == '0);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !insert && !o_test_valid);
  // verilator coverage_on
`endif

endmodule
