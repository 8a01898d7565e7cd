// ============================================================================
// pen_inact.sv : coefficient vectors over the inactive variables
// ============================================================================

module pen_inact
  import pen_pkg::*;
#(
    parameter int unsigned DEPTH = ERASED_MAX
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,

    // commands from pen_peel
    input  logic       i_cmd_valid,
    input  inact_cmd_t i_cmd,
    output logic       o_cmd_ready,

    // leftover rows to pen_dense
    output logic                 o_row_valid,
    output gf2_vec_t             o_row,
    output logic     [IDX_W-1:0] o_row_check,
    input  logic                 i_row_ready,

    // vectors to test, to pen_dense
    output logic                 o_test_valid,
    output gf2_vec_t             o_test_vec,
    output logic     [IDX_W-1:0] o_test_tag,
    input  logic                 i_test_ready,

    // label array entries to pen_dense
    output logic               o_lab_valid,
    output logic [  COL_W-1:0] o_lab_col,
    output logic [LABEL_W-1:0] o_lab,

    // vector writes of a state load
    input  logic                  i_vw_valid,
    input  logic     [IORD_W-1:0] i_vw_ordinal,
    input  gf2_vec_t              i_vw_vec,
    output logic                  o_vw_ready,

    // vector reads of pen_sched and pen_state
    input  logic                  i_vr_valid,
    input  logic     [IORD_W-1:0] i_vr_ordinal,
    output logic                  o_vr_ready,
    output logic                  o_vr_rsp_valid,
    output gf2_vec_t              o_vr_rsp,
    output logic                  o_vr_rsp_ecc,

    input  logic i_dense_idle,
    output logic o_idle,
    output logic o_err,

    output logic [ECC_CNT_W-1:0] o_ecc_ce,
    output logic [ECC_CNT_W-1:0] o_ecc_ue
);

  localparam int unsigned VEC_AW = $clog2(DEPTH);
  localparam int unsigned TEST_DEPTH = 2;
  localparam int unsigned TEST_CNT_W = $clog2(TEST_DEPTH + 1);
  localparam int unsigned TEST_BITS = INACT_MAX + IDX_W;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // command execution
  logic                                   exec;
  logic                                   reads_clear;
  logic                                   term_issue;
  logic                                   test_issue;
  logic                                   label_issue;
  logic                                   lsend_issue;
  logic                                   vrow_issue;
  logic                                   vrow_busy;
  logic                                   row_free;
  logic                                   cmd_ram;
  logic                                   cmd_quiet;
  logic                                   vw_take;
  logic                                   vr_take;
  logic     [           1:0]              pend_r;
  logic     [           1:0]              pend_nxt;
  logic     [TEST_CNT_W-1:0]              test_pend_r;
  logic     [TEST_CNT_W-1:0]              test_pend_nxt;

  // read pipeline
  logic                                   s1_term_r;
  logic                                   s1_test_r;
  logic     [     IDX_W-1:0]              s1_tag_r;
  logic                                   s2_term_r;
  logic                                   s2_test_r;
  logic     [     IDX_W-1:0]              s2_tag_r;
  logic                                   s1_label_r;
  logic                                   s2_label_r;
  logic                                   s1_vrow_r;
  logic                                   s2_vrow_r;
  logic                                   s1_vr_r;
  logic                                   s2_vr_r;
  logic     [   LABEL_W-1:0]              s1_label_value_r;
  logic     [   LABEL_W-1:0]              s2_label_value_r;

  // RAM port
  logic                                   ram_req;
  logic                                   ram_we;
  logic     [    VEC_AW-1:0]              ram_addr;
  gf2_vec_t                               ram_wdata;
  logic                                   ram_rvalid;
  gf2_vec_t                               ram_rdata;
  logic                                   ram_ce;
  logic                                   ram_ue;

  // accumulator and outputs
  gf2_vec_t                               acc_r;
  gf2_vec_t                               acc_nxt;
  logic                                   row_valid_r;
  logic                                   row_valid_nxt;
  gf2_vec_t                               row_r;
  logic     [     IDX_W-1:0]              row_check_r;
  logic                                   test_push;
  logic                                   test_valid;
  logic     [ TEST_BITS-1:0]              test_head;
  logic     [TEST_CNT_W-1:0]              test_free;
  logic                                   err_r;

  // label array and its stream to pen_dense
  logic     [ INACT_MAX-1:0][LABEL_W-1:0] label_r;
  logic                                   label_apply;
  logic                                   send_active_r;
  logic     [     COL_W-1:0]              send_col_r;
  logic                                   send_last;
  logic                                   lab_valid_r;
  logic     [     COL_W-1:0]              lab_col_r;
  logic     [   LABEL_W-1:0]              lab_r;

  // ==========================================================================
  // Command execution
  // ==========================================================================

  // A STORE or ROW takes the accumulator only after every TERM read before it
  // has returned. A TERM issued after a STORE then reads the stored word.
  // LABEL reads are counted with the TERMs, so an LSEND also waits for them.
  assign reads_clear = (pend_r == '0);

  // A VROW loads the row register when its read returns, so no other row is
  // let in while it is in flight.
  assign vrow_busy = s1_vrow_r || s2_vrow_r;
  assign row_free = !row_valid_r && !vrow_busy && !send_active_r;

  always_comb begin
    o_cmd_ready = 1'b0;
    if (i_rst_n && i_cmd_valid) begin
      unique case (i_cmd.op)
        INACT_UNIT:  o_cmd_ready = 1'b1;
        INACT_TERM:  o_cmd_ready = 1'b1;
        INACT_STORE: o_cmd_ready = reads_clear;
        INACT_ROW:   o_cmd_ready = reads_clear && row_free;
        INACT_VROW:  o_cmd_ready = row_free;
        INACT_TEST:  o_cmd_ready = (test_free > test_pend_r);
        INACT_LABEL: o_cmd_ready = !send_active_r;
        INACT_LSEND: o_cmd_ready = reads_clear && row_free && i_dense_idle;
        default:     o_cmd_ready = 1'b1;
      endcase
    end
  end

  assign exec = i_cmd_valid && o_cmd_ready;
  assign term_issue = exec && (i_cmd.op == INACT_TERM);
  assign test_issue = exec && (i_cmd.op == INACT_TEST);
  assign label_issue = exec && (i_cmd.op == INACT_LABEL);
  assign lsend_issue = exec && (i_cmd.op == INACT_LSEND);
  assign vrow_issue = exec && (i_cmd.op == INACT_VROW);
  assign cmd_ram = exec && (i_cmd.op != INACT_ROW) && (i_cmd.op != INACT_LSEND);

  // ==========================================================================
  // Vector port
  // ==========================================================================

  // Writes wait for a unit with no command offered or in progress. Reads use
  // any cycle that neither a command nor a write takes the RAM in.
  assign cmd_quiet = (pend_r == '0) && (test_pend_r == '0) && !vrow_busy && !row_valid_r
                     && !test_valid && !send_active_r && !lab_valid_r;
  assign o_vw_ready = i_rst_n && !i_cmd_valid && cmd_quiet;
  assign vw_take = i_vw_valid && o_vw_ready;
  assign o_vr_ready = i_rst_n && !cmd_ram && !vw_take;
  assign vr_take = i_vr_valid && o_vr_ready;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = VEC_AW'(i_cmd.ordinal);
    ram_wdata = '0;
    if (vw_take) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = VEC_AW'(i_vw_ordinal);
      ram_wdata = i_vw_vec;
    end else if (vr_take) begin
      ram_req  = 1'b1;
      ram_addr = VEC_AW'(i_vr_ordinal);
    end
    if (exec) begin
      unique case (i_cmd.op)
        INACT_UNIT: begin
          ram_req   = 1'b1;
          ram_we    = 1'b1;
          ram_wdata = gf2_vec_t'(1) << i_cmd.column;
        end
        INACT_STORE: begin
          ram_req   = 1'b1;
          ram_we    = 1'b1;
          ram_wdata = acc_r;
        end
        INACT_TERM, INACT_TEST, INACT_LABEL, INACT_VROW: begin
          ram_req = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  pen_ecc_sp #(
      .DEPTH(DEPTH),
      .WIDTH(INACT_MAX)
  ) u_vec_ram (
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
  // Read pipeline
  // ==========================================================================

  assign pend_nxt = pend_r + 2'(term_issue || label_issue) - 2'(s2_term_r || s2_label_r);
  assign test_pend_nxt = test_pend_r + TEST_CNT_W'(test_issue) - TEST_CNT_W'(s2_test_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_term_r   <= 1'b0;
      s1_test_r   <= 1'b0;
      s1_label_r  <= 1'b0;
      s1_vrow_r   <= 1'b0;
      s1_vr_r     <= 1'b0;
      s2_term_r   <= 1'b0;
      s2_test_r   <= 1'b0;
      s2_label_r  <= 1'b0;
      s2_vrow_r   <= 1'b0;
      s2_vr_r     <= 1'b0;
      pend_r      <= '0;
      test_pend_r <= '0;
    end else begin
      s1_term_r   <= term_issue;
      s1_test_r   <= test_issue;
      s1_label_r  <= label_issue;
      s1_vrow_r   <= vrow_issue;
      s1_vr_r     <= vr_take;
      s2_term_r   <= s1_term_r;
      s2_test_r   <= s1_test_r;
      s2_label_r  <= s1_label_r;
      s2_vrow_r   <= s1_vrow_r;
      s2_vr_r     <= s1_vr_r;
      pend_r      <= pend_nxt;
      test_pend_r <= test_pend_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_tag_r         <= i_cmd.tag;
    s2_tag_r         <= s1_tag_r;
    s1_label_value_r <= i_cmd.label;
    s2_label_value_r <= s1_label_value_r;
  end

  // ==========================================================================
  // Accumulator and leftover rows
  // ==========================================================================

  // An uncorrectable word is left out of the sum. The phase fails on o_err.
  always_comb begin
    acc_nxt       = acc_r;
    row_valid_nxt = row_valid_r && !i_row_ready;
    if (s2_term_r && !ram_ue) begin
      acc_nxt = acc_r ^ ram_rdata;
    end
    if (exec && (i_cmd.op == INACT_STORE)) begin
      acc_nxt = '0;
    end
    if (exec && (i_cmd.op == INACT_ROW)) begin
      acc_nxt       = '0;
      row_valid_nxt = 1'b1;
    end
    if (s2_vrow_r && !ram_ue) begin
      row_valid_nxt = 1'b1;
    end
    if (i_start) begin
      acc_nxt       = '0;
      row_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r       <= '0;
      row_valid_r <= 1'b0;
      err_r       <= 1'b0;
    end else begin
      acc_r       <= acc_nxt;
      row_valid_r <= row_valid_nxt;
      if (i_start) begin
        err_r <= 1'b0;
      end else if (ram_rvalid && ram_ue && !s2_vr_r) begin
        err_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (exec && (i_cmd.op == INACT_ROW)) begin
      row_r       <= acc_r;
      row_check_r <= i_cmd.tag;
    end else if (s2_vrow_r) begin
      row_r       <= ram_rdata;
      row_check_r <= s2_tag_r;
    end
  end

  assign o_row_valid    = row_valid_r && i_rst_n;
  assign o_row          = row_r;
  assign o_row_check    = row_check_r;

  // ==========================================================================
  // Vector read responses
  // ==========================================================================

  // Port reads do not set o_err. The reader gets the flag with its vector.
  assign o_vr_rsp_valid = s2_vr_r && i_rst_n;
  assign o_vr_rsp       = ram_rdata;
  assign o_vr_rsp_ecc   = s2_vr_r && ram_ue;

  // ==========================================================================
  // Vectors to test
  // ==========================================================================

  assign test_push      = s2_test_r && !ram_ue;

  pen_fifo #(
      .WIDTH(TEST_BITS),
      .DEPTH(TEST_DEPTH)
  ) u_test_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_start),
      .i_push (test_push),
      .i_data ({ram_rdata, s2_tag_r}),
      .i_pop  (test_valid && i_test_ready),
      .o_valid(test_valid),
      .o_data (test_head),
      .o_empty(),
      .o_full (),
      .o_free (test_free)
  );

  assign o_test_valid = test_valid && i_rst_n;
  assign o_test_vec   = test_head[TEST_BITS-1:IDX_W];
  assign o_test_tag   = test_head[IDX_W-1:0];

  // ==========================================================================
  // Label array
  // ==========================================================================

  // An uncorrectable vector leaves the array unchanged. The phase fails on o_err.
  assign label_apply  = s2_label_r && !ram_ue;

  always_ff @(posedge i_clk) begin
    for (int col = 0; col < INACT_MAX; col++) begin
      if (!i_rst_n || i_start) begin
        label_r[col] <= '0;
      end else if (label_apply && ram_rdata[col]) begin
        label_r[col] <= label_r[col] ^ s2_label_value_r;
      end
    end
  end

  // ==========================================================================
  // Label stream
  // ==========================================================================

  assign send_last = (send_col_r == COL_W'(INACT_MAX - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      send_active_r <= 1'b0;
      send_col_r    <= '0;
      lab_valid_r   <= 1'b0;
    end else begin
      if (lsend_issue) begin
        send_active_r <= 1'b1;
      end else if (send_active_r && send_last) begin
        send_active_r <= 1'b0;
      end
      if (send_active_r) begin
        send_col_r <= send_last ? '0 : send_col_r + 1'b1;
      end
      lab_valid_r <= send_active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_active_r) begin
      lab_col_r <= send_col_r;
      lab_r     <= label_r[send_col_r];
    end
  end

  assign o_lab_valid = lab_valid_r && i_rst_n;
  assign o_lab_col = lab_col_r;
  assign o_lab = lab_r;

  // ==========================================================================
  // Status and SEC-DED events
  // ==========================================================================

  assign o_idle = !i_cmd_valid && cmd_quiet && i_dense_idle;
  assign o_err = err_r;
  assign o_ecc_ce = ECC_CNT_W'(ram_rvalid && ram_ce);
  assign o_ecc_ue = ECC_CNT_W'(ram_rvalid && ram_ue);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ));

  // A start clears the row and test outputs, so it must find them empty
  a_start_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !i_cmd_valid && cmd_quiet);

  a_read_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_term_r || s2_test_r || s2_label_r || s2_vrow_r || s2_vr_r |-> ram_rvalid);

  a_term_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r <= 2'd2);

  a_test_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_push |-> test_free != '0);

  a_row_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_valid && !i_row_ready |=> o_row_valid && $stable(
      o_row
  ) && $stable(
      o_row_check
  ));

  // label stream: entries 0 to 127 in order, one a cycle, none skipped
  a_lsend_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(lab_valid_r) |-> lab_col_r == '0);

  a_lsend_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lab_valid_r && (lab_col_r != COL_W'(INACT_MAX - 1)) && !i_start |=>
      lab_valid_r && (lab_col_r == $past(
      lab_col_r
  ) + 1'b1));

  a_lsend_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lab_valid_r && (lab_col_r == COL_W'(INACT_MAX - 1)) |=> !lab_valid_r);

  // no array update while it is sent, no row to pen_dense beside the stream
  a_lsend_array_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_active_r |-> !s1_label_r && !s2_label_r);

  a_lsend_no_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lab_valid |-> !o_row_valid);

  // VROW: one row in flight, the row register free when its read returns
  a_vrow_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s1_vrow_r && s2_vrow_r));

  a_vrow_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_vrow_r |-> !row_valid_r);

  // vector port: one RAM user a cycle, writes only while idle, no read
  // beside a command access, responses in order two cycles after the read
  a_ram_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({cmd_ram, vw_take, vr_take}));

  a_vw_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vw_take |-> !i_cmd_valid && (pend_r == '0) && (test_pend_r == '0) && !vrow_busy
      && !row_valid_r && !test_valid && !send_active_r);

  a_vr_no_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vr_take |-> !cmd_ram && !ram_we);

  a_vr_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vr_take |=> ##1 o_vr_rsp_valid);

  a_vr_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vr_rsp_valid |-> $past(vr_take, 2));

  a_vr_rsp_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vr_rsp_valid |-> !s2_term_r && !s2_test_r && !s2_label_r && !s2_vrow_r);

  a_vw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vw_valid && !o_vw_ready |=> i_vw_valid && $stable(
      i_vw_ordinal
  ) && $stable(
      i_vw_vec
  ));

  a_vr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vr_valid && !o_vr_ready |=> i_vr_valid && $stable(
      i_vr_ordinal
  ));

endmodule
