// ============================================================================
// tb_peel.sv : flat-port harness shell around pen_peel and pen_inact
// ============================================================================

module tb_peel
  import pen_pkg::*;
#(
    parameter int unsigned SEGS    = SEG_MAX,
    parameter int unsigned CHKS    = CHK_MAX,
    parameter int unsigned RECORDS = RECORD_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // job
    input  logic [       7:0] i_opcode,
    input  logic [PROF_W-1:0] i_profile,
    input  logic [ CNT_W-1:0] i_n,
    input  logic [ CNT_W-1:0] i_k,
    input  logic [ CNT_W-1:0] i_m,
    input  logic [ADDR_W-1:0] i_erasure_addr,
    input  logic [ SEQ_W-1:0] i_seq,
    input  logic              i_crc_erase,
    input  logic              i_kind_rs,
    input  logic              i_check,
    input  logic              i_start,
    input  logic              i_abort,
    output logic              o_done,

    // summary
    output logic [  CNT_W-1:0] o_erased,
    output logic [  CNT_W-1:0] o_erased_source,
    output logic [  CNT_W-1:0] o_resolved,
    output logic [    REC_W:0] o_rec_len,
    output logic [    REC_W:0] o_rec_first,
    output logic [INACT_W-1:0] o_inactivations,
    output logic [INACT_W-1:0] o_sum_rank,
    output logic               o_cap_erasures,
    output logic               o_cap_inact,
    output logic               o_stalled,
    output logic               o_bus_error,
    output logic               o_ecc_error,
    output logic [  CNT_W-1:0] o_residual,

    // location
    input  logic             i_locate,
    input  logic             i_chk_fail_valid,
    input  logic [IDX_W-1:0] i_chk_fail_check,
    output logic [      1:0] o_loc_match,
    output logic [IDX_W-1:0] o_loc_seg,
    output logic             o_loc_ecc,
    output logic [      3:0] o_loc_step,
    output logic [      3:0] o_peel_state,

    // bitmap read
    output logic               o_rd_req_valid,
    output logic [ ADDR_W-1:0] o_rd_addr,
    output logic [BEATS_W-1:0] o_rd_beats,
    input  logic               i_rd_req_ready,
    input  logic               i_rd_rsp_valid,
    input  logic [ DATA_W-1:0] i_rd_data,
    input  logic               i_rd_bus_error,
    input  logic               i_rd_ecc_error,
    input  logic               i_rd_last,
    output logic               o_rd_rsp_ready,

    // segments that failed their CRC
    input logic             i_crc_fail_valid,
    input logic [IDX_W-1:0] i_crc_fail_seg,

    // column lookups
    output logic              o_col_req_valid,
    output logic [PROF_W-1:0] o_col_slot,
    output logic [ IDX_W-1:0] o_col_index,
    input  logic              i_col_req_ready,
    input  logic              i_col_rsp_valid,
    input  logic [ IDX_W-1:0] i_col_index,
    input  logic              i_col_last,
    input  logic              i_col_empty,
    input  logic              i_col_ecc,
    output logic              o_col_rsp_ready,

    // data-phase reads
    input  logic             i_rec_req_valid,
    input  logic [REC_W-1:0] i_rec_req,
    output logic             o_rec_req_ready,
    output logic             o_rec_rsp_valid,
    output logic [IDX_W-1:0] o_rec_var,
    output logic [IDX_W-1:0] o_rec_chk,
    output logic             o_rec_rsp_ecc,
    input  logic             i_var_req_valid,
    input  logic [IDX_W-1:0] i_var_req,
    output logic             o_var_req_ready,
    output logic             o_var_rsp_valid,
    output logic             o_var_erased,
    output logic             o_var_resolved,
    output logic             o_var_inactive,
    output logic             o_var_zero_vec,
    output logic [ORD_W-1:0] o_var_ordinal,
    output logic [REC_W-1:0] o_var_rec_index,
    output logic             o_var_rsp_ecc,
    input  logic             i_var_failed,

    // row list lookups
    output logic              o_row_req_valid,
    output logic [PROF_W-1:0] o_row_slot,
    output logic [ IDX_W-1:0] o_row_index,
    input  logic              i_row_req_ready,
    input  logic              i_row_rsp_valid,
    input  logic [ IDX_W-1:0] i_row_index,
    input  logic              i_row_last,
    input  logic              i_row_empty,
    input  logic              i_row_ecc,
    output logic              o_row_rsp_ready,

    // pen_dense, seen by the harness
    output logic                 o_col_valid,
    output logic [    COL_W-1:0] o_col,
    output logic [    IDX_W-1:0] o_col_var,
    output logic                 o_drow_fire,
    output logic [INACT_MAX-1:0] o_drow,
    output logic [    IDX_W-1:0] o_drow_check,
    output logic                 o_dtest_fire,
    output logic [INACT_MAX-1:0] o_dtest_vec,
    output logic [    IDX_W-1:0] o_dtest_tag,
    output logic                 o_dense_idle,
    output logic [  INACT_W-1:0] o_rank,
    output logic                 o_test_valid,
    output logic [    IDX_W-1:0] o_test_tag,
    output logic                 o_test_determined,
    output logic                 o_dq_valid,
    output logic [    COL_W-1:0] o_dq_index,
    output logic                 o_dq_rsp_valid,
    output logic                 o_dq_pivot,
    output logic                 o_dq_determined,
    output logic [    IDX_W-1:0] o_dq_var,

    // commands to pen_inact, for the harness checks
    output logic              o_cmd_fire,
    output logic [       2:0] o_cmd_op,
    output logic [IORD_W-1:0] o_cmd_ordinal,
    output logic [ COL_W-1:0] o_cmd_column,
    output logic [ IDX_W-1:0] o_cmd_tag,

    // state load and RESUME
    input  logic               i_vs_wr_valid,
    input  logic [  IDX_W-1:0] i_vs_wr_index,
    input  logic [       31:0] i_vs_wr,
    output logic               o_vs_wr_ready,
    input  logic [        7:0] i_state_kind,
    input  logic [INACT_W-1:0] i_state_inact,
    output logic [  CNT_W-1:0] o_rs_used,
    output logic [  CNT_W-1:0] o_rs_arrivals,
    output logic [INACT_W-1:0] o_rs_new_pivots,
    output logic [  CNT_W-1:0] o_rs_touched,
    output logic [  CNT_W-1:0] o_rs_determined,

    // harness model of pen_inact and pen_dense for RESUME phases
    input  logic               i_model,
    input  logic               i_m_cmd_ready,
    input  logic               i_m_inact_idle,
    input  logic               i_m_inact_err,
    input  logic [INACT_W-1:0] i_m_rank,
    input  logic               i_m_test_valid,
    input  logic [  IDX_W-1:0] i_m_test_tag,
    input  logic               i_m_test_determined,
    input  logic               i_m_test_touched,
    input  logic               i_m_dq_rsp_valid,
    input  logic [  IDX_W-1:0] i_m_dq_src_check,
    output logic               o_cmd_valid,

    output logic [ECC_CNT_W-1:0] o_ecc_ce,
    output logic [ECC_CNT_W-1:0] o_ecc_ue,
    output logic [ECC_CNT_W-1:0] o_inact_ce,
    output logic [ECC_CNT_W-1:0] o_inact_ue,

    // hazards of the check pipeline, for the harness to count
    output logic o_hz_forward,
    output logic o_hz_inflight,
    output logic o_hz_overtake
);

  job_t        job;
  peel_sum_t   sum;
  rd_req_t     rd_req;
  rd_rsp_t     rd_rsp;
  lk_req_t     col_req;
  lk_rsp_t     col_rsp;
  rec_t        rec_rsp;
  vstate_t     var_rsp;
  lk_req_t     row_req;
  lk_rsp_t     row_rsp;

  // pen_peel to pen_inact and pen_dense
  logic        cmd_valid;
  inact_cmd_t  cmd;
  logic        cmd_ready;
  logic        inact_idle;
  logic        inact_err;
  dense_test_t test;
  dense_info_t dq_rsp;
  loc_res_t    loc;
  logic        drow_valid;
  logic        drow_ready;
  logic        dtest_valid;
  logic        dtest_ready;
  logic        dense_idle;
  logic        test_valid;
  logic        dq_rsp_valid;

  // RESUME ports and the two sources of the pen_inact and pen_dense inputs
  state_info_t state_info;
  // The error bits of the RESUME result repeat those of o_sum, which the
  // harness checks
  /* verilator lint_off UNUSEDSIGNAL */
  resume_sum_t resume_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        unit_cmd_ready;
  logic        unit_inact_idle;
  logic        unit_inact_err;
  logic [INACT_W-1:0] unit_rank;
  logic        unit_test_valid;
  dense_test_t unit_test;
  logic        unit_dq_rsp_valid;
  dense_info_t unit_dq_rsp;
  logic        peel_col_valid;
  logic        peel_dq_valid;

  // label stream of pen_inact to pen_dense
  logic               label_valid;
  logic [  COL_W-1:0] label_col;
  logic [LABEL_W-1:0] label_value;

  // Fields the unit must not use are filled from the sequence number.
  always_comb begin
    job              = '0;
    job.seq          = i_seq;
    job.opcode       = opcode_e'(i_opcode);
    job.profile      = i_profile;
    job.block_base   = {i_seq, i_seq, 8'h00};
    job.erasure_addr = i_erasure_addr;
    job.scratch_base = {i_seq, 24'h0};
    job.kind         = i_kind_rs ? KIND_RS : KIND_BINARY;
    job.n            = i_n;
    job.k            = i_k;
    job.m            = i_m;
    job.crc_erase    = i_crc_erase;
    job.flags.check  = i_check;
  end

  assign rd_rsp = '{
          data: i_rd_data,
          bus_error: i_rd_bus_error,
          ecc_error: i_rd_ecc_error,
          last: i_rd_last
      };
  assign row_rsp = '{
          index: i_row_index,
          last: i_row_last,
          empty: i_row_empty,
          ecc_error: i_row_ecc
      };
  assign col_rsp = '{
          index: i_col_index,
          last: i_col_last,
          empty: i_col_empty,
          ecc_error: i_col_ecc
      };

  pen_peel #(
      .SEGS   (SEGS),
      .CHKS   (CHKS),
      .RECORDS(RECORDS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job           (job),
      .i_start         (i_start),
      .i_abort         (i_abort),
      .o_done          (o_done),
      .o_sum           (sum),
      .o_rd_req_valid  (o_rd_req_valid),
      .o_rd_req        (rd_req),
      .i_rd_req_ready  (i_rd_req_ready),
      .i_rd_rsp_valid  (i_rd_rsp_valid),
      .i_rd_rsp        (rd_rsp),
      .o_rd_rsp_ready  (o_rd_rsp_ready),
      .i_crc_fail_valid(i_crc_fail_valid),
      .i_crc_fail_seg  (i_crc_fail_seg),
      .i_locate        (i_locate),
      .o_loc           (loc),
      .i_chk_fail_valid(i_chk_fail_valid),
      .i_chk_fail_check(i_chk_fail_check),
      .o_col_req_valid (o_col_req_valid),
      .o_col_req       (col_req),
      .i_col_req_ready (i_col_req_ready),
      .i_col_rsp_valid (i_col_rsp_valid),
      .i_col_rsp       (col_rsp),
      .o_col_rsp_ready (o_col_rsp_ready),
      .i_rec_req_valid (i_rec_req_valid),
      .i_rec_req       (i_rec_req),
      .o_rec_req_ready (o_rec_req_ready),
      .o_rec_rsp_valid (o_rec_rsp_valid),
      .o_rec_rsp       (rec_rsp),
      .o_rec_rsp_ecc   (o_rec_rsp_ecc),
      .i_var_req_valid (i_var_req_valid),
      .i_var_req       (i_var_req),
      .o_var_req_ready (o_var_req_ready),
      .o_var_rsp_valid (o_var_rsp_valid),
      .o_var_rsp       (var_rsp),
      .o_var_rsp_ecc   (o_var_rsp_ecc),
      .i_var_failed    (i_var_failed),
      .o_row_req_valid (o_row_req_valid),
      .o_row_req       (row_req),
      .i_row_req_ready (i_row_req_ready),
      .i_row_rsp_valid (i_row_rsp_valid),
      .i_row_rsp       (row_rsp),
      .o_row_rsp_ready (o_row_rsp_ready),
      .o_cmd_valid     (cmd_valid),
      .o_cmd           (cmd),
      .i_cmd_ready     (cmd_ready),
      .i_inact_idle    (inact_idle),
      .i_inact_err     (inact_err),
      .o_col_valid     (peel_col_valid),
      .o_col           (o_col),
      .o_col_var       (o_col_var),
      .i_rank          (i_model ? i_m_rank : unit_rank),
      .i_test_valid    (test_valid),
      .i_test          (test),
      .o_dq_valid      (peel_dq_valid),
      .o_dq_index      (o_dq_index),
      .i_dq_rsp_valid  (dq_rsp_valid),
      .i_dq_rsp        (dq_rsp),
      .i_vs_wr_valid   (i_vs_wr_valid),
      .i_vs_wr_index   (i_vs_wr_index),
      .i_vs_wr         (vstate_t'(i_vs_wr)),
      .o_vs_wr_ready   (o_vs_wr_ready),
      .i_state_info    (state_info),
      .o_resume_sum    (resume_sum),
      .o_ecc_ce        (o_ecc_ce),
      .o_ecc_ue        (o_ecc_ue)
  );

  pen_inact u_inact (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_cmd_valid (cmd_valid && !i_model),
      .i_cmd       (cmd),
      .o_cmd_ready (unit_cmd_ready),
      .o_row_valid (drow_valid),
      .o_row       (o_drow),
      .o_row_check (o_drow_check),
      .i_row_ready (drow_ready),
      .o_test_valid(dtest_valid),
      .o_test_vec  (o_dtest_vec),
      .o_test_tag  (o_dtest_tag),
      .i_test_ready(dtest_ready),
      .o_lab_valid (label_valid),
      .o_lab_col   (label_col),
      .o_lab       (label_value),
      .i_dense_idle(dense_idle),
      .o_idle      (unit_inact_idle),
      .o_err       (unit_inact_err),
      .o_ecc_ce    (o_inact_ce),
      .o_ecc_ue    (o_inact_ue),
      // State load and vector read ports belong to pen_state and pen_sched,
      // which this bench leaves out
      /* verilator lint_off PINCONNECTEMPTY */
      .i_vw_valid    (1'b0),
      .i_vw_ordinal  ('0),
      .i_vw_vec      ('0),
      .o_vw_ready    (),
      .i_vr_valid    (1'b0),
      .i_vr_ordinal  ('0),
      .o_vr_ready    (),
      .o_vr_rsp_valid(),
      .o_vr_rsp      (),
      .o_vr_rsp_ecc  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  pen_dense u_dense (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_col_valid   (o_col_valid && !i_model),
      .i_col         (o_col),
      .i_col_var     (o_col_var),
      .i_row_valid   (drow_valid),
      .i_row         (o_drow),
      .i_row_check   (o_drow_check),
      .o_row_ready   (drow_ready),
      .i_test_valid  (dtest_valid),
      .i_test_vec    (o_dtest_vec),
      .i_test_tag    (o_dtest_tag),
      .o_test_ready  (dtest_ready),
      .o_test_valid  (unit_test_valid),
      .o_test        (unit_test),
      .o_rank        (unit_rank),
      .o_idle        (dense_idle),
      .i_lab_valid   (label_valid),
      .i_lab_col     (label_col),
      .i_lab         (label_value),
      .i_dq_valid    (o_dq_valid && !i_model),
      .i_dq_index    (o_dq_index),
      .o_dq_rsp_valid(unit_dq_rsp_valid),
      .o_dq_rsp      (unit_dq_rsp),
      // The reduce port and the column outputs serve pen_state and pen_sched
      /* verilator lint_off PINCONNECTEMPTY */
      .i_red_valid   (1'b0),
      .i_red_vec     ('0),
      .o_red_ready   (),
      .o_red_valid   (),
      .o_red_vec     (),
      .o_red_touched (),
      .o_pivots      (),
      .o_free        ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // RESUME phases run against the harness model of pen_inact and pen_dense,
  // whose latency and backpressure the harness draws at random
  always_comb begin
    state_info               = '0;
    state_info.kind          = state_kind_e'(i_state_kind);
    state_info.inactivations = i_state_inact;
    cmd_ready                = i_model ? i_m_cmd_ready : unit_cmd_ready;
    inact_idle               = i_model ? i_m_inact_idle : unit_inact_idle;
    inact_err                = i_model ? i_m_inact_err : unit_inact_err;
    test_valid               = i_model ? i_m_test_valid : unit_test_valid;
    test                     = unit_test;
    dq_rsp_valid             = i_model ? i_m_dq_rsp_valid : unit_dq_rsp_valid;
    dq_rsp                   = unit_dq_rsp;
    if (i_model) begin
      test           = '0;
      test.tag       = i_m_test_tag;
      test.determined = i_m_test_determined;
      test.touched   = i_m_test_touched;
      dq_rsp         = '0;
      dq_rsp.src_check = i_m_dq_src_check;
    end
  end

  assign o_col_valid     = peel_col_valid;
  assign o_dq_valid      = peel_dq_valid;
  assign o_rank          = i_model ? i_m_rank : unit_rank;
  assign o_cmd_valid     = cmd_valid;
  assign o_rs_used       = resume_sum.used;
  assign o_rs_arrivals   = resume_sum.arrivals;
  assign o_rs_new_pivots = resume_sum.new_pivots;
  assign o_rs_touched    = resume_sum.touched;
  assign o_rs_determined = resume_sum.determined;

  assign o_drow_fire       = drow_valid && drow_ready;
  assign o_dtest_fire      = dtest_valid && dtest_ready;
  assign o_dense_idle      = dense_idle;
  assign o_test_valid      = test_valid;
  assign o_test_tag        = test.tag;
  assign o_test_determined = test.determined;
  assign o_dq_rsp_valid    = dq_rsp_valid;
  assign o_dq_pivot        = dq_rsp.pivot;
  assign o_dq_determined   = dq_rsp.determined;
  assign o_dq_var          = dq_rsp.var_index;

  assign o_cmd_fire        = cmd_valid && cmd_ready;
  assign o_cmd_op          = cmd.op;
  assign o_cmd_ordinal     = cmd.ordinal;
  assign o_cmd_column      = cmd.column;
  assign o_cmd_tag         = cmd.tag;

  // ==========================================================================
  // Hazard probes
  // ==========================================================================

  // A decrement whose read of the check came before the write-back of the
  // previous op on that check, so that only the forwarding entry holds the
  // current word.
  logic     [pen_peel_pkg::CHK_BANKS-1:0]            hz_wr_prev;
  logic     [pen_peel_pkg::CHK_BANKS-1:0][IDX_W-1:0] hz_wr_index_prev;
  int                                                hz_bank;

  always_ff @(posedge i_clk) begin
    hz_wr_prev       <= u_dut.u_chk.wr_en_r;
    hz_wr_index_prev <= u_dut.u_chk.wr_index_r;
  end

  assign hz_bank = int'(u_dut.u_chk.s2_bank);
  assign o_hz_forward = u_dut.u_chk.s2_valid_r && (u_dut.u_chk.s2_op_r.op == pen_peel_pkg::CHK_OP_DEC)
                        && hz_wr_prev[hz_bank]
                        && (hz_wr_index_prev[hz_bank] == u_dut.u_chk.s2_op_r.chk_index);

  // A ripple entry found stale while the decrement that empties its check is
  // still in flight, in the lookups or in the check pipeline
  logic hz_empty[CHKS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      for (int c = 0; c < int'(CHKS); c++) begin
        hz_empty[c] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < int'(pen_peel_pkg::CHK_BANKS); b++) begin
        if (u_dut.u_chk.wr_en_r[b]) begin
          hz_empty[u_dut.u_chk.wr_index_r[b]] <= (u_dut.u_chk.wr_state_r[b].count == '0);
        end
      end
    end
  end

  assign o_hz_inflight = u_dut.u_var.s2_valid_r && !u_dut.u_var.resolve
                         && !hz_empty[u_dut.u_var.s2_res_r.chk_index];

  // An edge issued while the other bank still queues an edge that arrived
  // earlier: the edge taken straight from the input, or a queue head that is
  // younger than the other head.
  int unsigned hz_seq;
  int unsigned hz_age[pen_peel_pkg::CHK_BANKS][$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      hz_seq <= 0;
      for (int b = 0; b < int'(pen_peel_pkg::CHK_BANKS); b++) begin
        hz_age[b].delete();
      end
    end else begin
      for (int b = 0; b < int'(pen_peel_pkg::CHK_BANKS); b++) begin
        if (u_dut.u_chk.edge_pop[b]) begin
          void'(hz_age[b].pop_front());
        end
        if (u_dut.u_chk.edge_push[b]) begin
          hz_age[b].push_back(hz_seq);
        end
      end
      if (u_dut.chk_edge_valid && u_dut.chk_edge_ready) begin
        hz_seq <= hz_seq + 1;
      end
    end
  end

  always_comb begin
    o_hz_overtake = 1'b0;
    for (int b = 0; b < int'(pen_peel_pkg::CHK_BANKS); b++) begin
      for (int o = 0; o < int'(pen_peel_pkg::CHK_BANKS); o++) begin
        if (o != b && hz_age[o].size() != 0) begin
          if (u_dut.u_chk.edge_direct && (int'(u_dut.u_chk.edge_bank) == b)) begin
            o_hz_overtake = 1'b1;
          end
          if (u_dut.u_chk.edge_pop[b] && hz_age[b].size() != 0 && hz_age[o][0] < hz_age[b][0]) begin
            o_hz_overtake = 1'b1;
          end
        end
      end
    end
  end

  assign o_erased          = sum.erased;
  assign o_erased_source   = sum.erased_source;
  assign o_resolved        = sum.resolved;
  assign o_rec_len         = sum.rec_len;
  assign o_rec_first       = sum.rec_first;
  assign o_inactivations   = sum.inactivations;
  assign o_sum_rank        = sum.rank;
  assign o_cap_erasures    = sum.cap_erasures;
  assign o_cap_inact       = sum.cap_inact;
  assign o_stalled         = sum.stalled;
  assign o_bus_error       = sum.bus_error;
  assign o_ecc_error       = sum.ecc_error;
  assign o_residual        = sum.residual;
  assign o_loc_match       = loc.match;
  assign o_loc_seg         = loc.seg;
  assign o_loc_ecc         = loc.ecc_error;
  assign o_loc_step        = u_dut.u_locate.step_r;
  assign o_peel_state      = u_dut.state_r;
  assign o_rd_addr         = rd_req.addr;
  assign o_rd_beats        = rd_req.beats;
  assign o_col_slot        = col_req.slot;
  assign o_row_slot        = row_req.slot;
  assign o_row_index       = row_req.index;
  assign o_col_index       = col_req.index;
  assign o_rec_var         = rec_rsp.var_index;
  assign o_rec_chk         = rec_rsp.chk_index;
  assign o_var_erased      = var_rsp.erased;
  assign o_var_resolved    = var_rsp.resolved;
  assign o_var_inactive    = var_rsp.inactive;
  assign o_var_zero_vec    = var_rsp.zero_vec;
  assign o_var_ordinal     = var_rsp.ordinal;
  assign o_var_rec_index   = var_rsp.rec_index;

endmodule
