// ============================================================================
// pen_peel.sv : binary structure phase, peeling decoder
// ============================================================================

module pen_peel
  import pen_pkg::*;
  import pen_peel_pkg::*;
#(
    parameter int unsigned SEGS    = SEG_MAX,
    parameter int unsigned CHKS    = CHK_MAX,
    parameter int unsigned RECORDS = RECORD_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // job control
    // verilator lint_off UNUSEDSIGNAL
    // The job word also carries the data-phase fields of other units.
    input  job_t      i_job,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      i_start,
    input  logic      i_abort,
    output logic      o_done,
    output peel_sum_t o_sum,

    // erasure bitmap read
    output logic    o_rd_req_valid,
    output rd_req_t o_rd_req,
    input  logic    i_rd_req_ready,
    input  logic    i_rd_rsp_valid,
    input  rd_rsp_t i_rd_rsp,
    output logic    o_rd_rsp_ready,

    // segments that failed their CRC in the data phase
    input logic             i_crc_fail_valid,
    input logic [IDX_W-1:0] i_crc_fail_seg,

    // location of a wrong received segment
    input  logic                 i_locate,
    output loc_res_t             o_loc,
    input  logic                 i_chk_fail_valid,
    input  logic     [IDX_W-1:0] i_chk_fail_check,

    // column list lookups
    output logic    o_col_req_valid,
    output lk_req_t o_col_req,
    input  logic    i_col_req_ready,
    input  logic    i_col_rsp_valid,
    input  lk_rsp_t i_col_rsp,
    output logic    o_col_rsp_ready,

    // record and variable state reads of the data phase
    input  logic                i_rec_req_valid,
    input  logic    [REC_W-1:0] i_rec_req,
    output logic                o_rec_req_ready,
    output logic                o_rec_rsp_valid,
    output rec_t                o_rec_rsp,
    output logic                o_rec_rsp_ecc,
    input  logic                i_var_req_valid,
    input  logic    [IDX_W-1:0] i_var_req,
    output logic                o_var_req_ready,
    output logic                o_var_rsp_valid,
    output vstate_t             o_var_rsp,
    output logic                o_var_rsp_ecc,
    input  logic                i_var_failed,

    // row list lookups of the elimination walks
    output logic    o_row_req_valid,
    output lk_req_t o_row_req,
    input  logic    i_row_req_ready,
    input  logic    i_row_rsp_valid,
    input  lk_rsp_t i_row_rsp,
    output logic    o_row_rsp_ready,

    // coefficient vectors and dense elimination
    output logic                      o_cmd_valid,
    output inact_cmd_t                o_cmd,
    input  logic                      i_cmd_ready,
    input  logic                      i_inact_idle,
    input  logic                      i_inact_err,
    output logic                      o_col_valid,
    output logic        [  COL_W-1:0] o_col,
    output logic        [  IDX_W-1:0] o_col_var,
    input  logic        [INACT_W-1:0] i_rank,
    input  logic                      i_test_valid,
    input  dense_test_t               i_test,
    output logic                      o_dq_valid,
    output logic        [  COL_W-1:0] o_dq_index,
    input  logic                      i_dq_rsp_valid,
    input  dense_info_t               i_dq_rsp,

    // state load and RESUME
    input  logic                    i_vs_wr_valid,
    input  logic        [IDX_W-1:0] i_vs_wr_index,
    input  vstate_t                 i_vs_wr,
    output logic                    o_vs_wr_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The generation and the column sets are for other units.
    input  state_info_t             i_state_info,
    // verilator lint_on UNUSEDSIGNAL
    output resume_sum_t             o_resume_sum,

    output logic [ECC_CNT_W-1:0] o_ecc_ce,
    output logic [ECC_CNT_W-1:0] o_ecc_ue
);


  // ==========================================================================
  // Declarations
  // ==========================================================================

  // sequencing
  peel_state_e               state_r;
  peel_state_e               state_nxt;
  logic                      flush;
  logic                      stop;
  logic                      abort_r;
  logic                      binary;
  logic                      cap_e;
  logic        [  CNT_W-1:0] unresolved;
  logic                      cap_inact_r;
  logic                      cap_inact_nxt;
  logic                      elim_ran_r;
  logic                      bus_err_r;
  logic                      bus_err_nxt;
  logic                      ecc_err_r;
  logic                      ecc_err_nxt;
  logic                      done_r;
  logic                      done_nxt;
  logic                      stalled_r;
  logic                      stalled_nxt;
  logic                      intake_idle;
  logic                      peel_idle;
  logic                      drain_idle;

  // inactivation
  logic                      cur_read;
  logic        [  IDX_W-1:0] cur_index;
  logic                      cur_busy;
  logic                      cur_ecc_err;
  logic                      hit_r;
  logic        [  IDX_W-1:0] hit_index_r;
  vstate_t                   inact_state;
  logic                      inact_go;
  inact_cmd_t                unit_cmd;
  logic        [INACT_W-1:0] inact_r;
  logic        [    REC_W:0] rec_first_r;
  logic                      col_valid;

  // elimination walks
  logic                      elim_go;
  logic                      elim_cut;
  logic                      elim_done;
  logic                      elim_idle;
  logic                      elim_err;
  logic        [  CNT_W-1:0] elim_resolved;
  logic        [INACT_W-1:0] elim_rank;
  logic                      unit_ready;
  logic                      elim_rec_valid;
  logic        [  REC_W-1:0] elim_rec_index;
  logic                      elim_chk_valid;
  logic        [  IDX_W-1:0] elim_chk_index;
  logic                      elim_var_rd_valid;
  logic        [  IDX_W-1:0] elim_var_rd_index;
  logic                      elim_var_wr_valid;
  logic        [  IDX_W-1:0] elim_var_wr_index;
  vstate_t                   elim_var_wr_state;

  // internal use of the data-phase ports
  logic                      var_init_any;
  logic        [  IDX_W-1:0] var_init_index;
  vstate_t                   var_init_word;
  logic                      var_ext_valid;
  logic        [  IDX_W-1:0] var_ext_index;
  logic                      var_ext_rsp_valid;
  vstate_t                   var_ext_rsp;
  logic                      var_ext_ecc;
  logic                      var_int_s1_r;
  logic                      var_int_s2_r;
  logic                      fail_merge;
  logic                      fail_merge_s1_r;
  logic                      fail_merge_s2_r;
  logic                      rec_ext_valid;
  logic        [  REC_W-1:0] rec_ext_index;
  logic                      rec_ext_ready;
  logic                      rec_ext_rsp_valid;
  logic                      rec_int_s1_r;
  logic                      rec_int_s2_r;
  logic                      chk_read_valid;
  logic        [  IDX_W-1:0] chk_read_index;
  chk_state_t                chk_read_state;
  logic                      scan_any;

  // residual checks
  logic                      resid_go;
  logic                      resid_done;
  logic                      resid_idle;
  logic                      resid_err;
  logic        [  CNT_W-1:0] residual;
  logic                      resid_var_rd_valid;
  logic        [  IDX_W-1:0] resid_var_rd_index;
  logic                      resid_lk_valid;
  logic        [  IDX_W-1:0] resid_lk_var;
  logic                      resid_chk_valid;
  logic        [  IDX_W-1:0] resid_chk_index;
  logic                      mark_valid;
  logic        [  IDX_W-1:0] mark_index;
  logic                      list_valid;
  logic        [  REC_W-1:0] list_addr;
  rec_t                      list_entry;
  chk_op_e                   chk_scan_op;
  logic        [  IDX_W-1:0] chk_scan_index;

  // location
  logic                      loc_go;
  logic                      loc_run;
  logic                      loc_done;
  logic                      loc_rec_valid;
  logic        [  REC_W-1:0] loc_rec_index;
  logic                      loc_var_rd_valid;
  logic        [  IDX_W-1:0] loc_var_rd_index;
  logic                      loc_row_req_valid;
  lk_req_t                   loc_row_req;
  logic                      loc_row_rsp_ready;
  logic                      loc_cmd_valid;
  inact_cmd_t                loc_cmd;
  logic                      loc_dq_valid;
  logic        [  COL_W-1:0] loc_dq_index;
  logic                      loc_set_valid;
  logic        [  IDX_W-1:0] loc_set_seg;
  logic                      lab_ce;
  logic                      lab_ue;
  logic                      elim_row_req_valid;
  lk_req_t                   elim_row_req;
  logic                      elim_row_rsp_ready;
  logic                      elim_cmd_valid;
  inact_cmd_t                elim_cmd;
  logic                      elim_dq_valid;
  logic        [  COL_W-1:0] elim_dq_index;

  // state load and RESUME
  logic                      vs_wr_fire;
  logic                      vs_wr_keep;
  logic                      vs_wr_valid_r;
  logic        [  IDX_W-1:0] vs_wr_index_r;
  vstate_t                   vs_wr_r;
  logic                      elim_image;
  logic                      mode_elim_r;
  logic                      mode_eras_r;
  logic                      rsm_go;
  logic                      rsm_run;
  logic                      rsm_cmd_own;
  logic                      rsm_done;
  logic                      rsm_idle;
  logic                      rsm_err;
  resume_sum_t               rsm_sum;
  logic        [  CNT_W-1:0] rsm_erased;
  logic        [  CNT_W-1:0] rsm_erased_source;
  logic        [  CNT_W-1:0] rsm_resolved;
  logic                      rsm_beat_take;
  logic                      rsm_var_rd_valid;
  logic        [  IDX_W-1:0] rsm_var_rd_index;
  logic                      rsm_var_wr_valid;
  logic        [  IDX_W-1:0] rsm_var_wr_index;
  vstate_t                   rsm_var_wr_state;
  logic                      rsm_fail_rd_valid;
  logic        [  IDX_W-1:0] rsm_fail_rd_index;
  logic                      rsm_list_valid;
  logic        [  REC_W-1:0] rsm_list_addr;
  rec_t                      rsm_list;
  logic                      rsm_rec_valid;
  logic        [  REC_W-1:0] rsm_rec_index;
  logic                      rsm_col_valid;
  logic        [  COL_W-1:0] rsm_col;
  logic                      rsm_cmd_valid;
  inact_cmd_t                rsm_cmd;
  logic                      rsm_dq_valid;
  logic        [  COL_W-1:0] rsm_dq_index;
  logic                      beat_valid;
  logic        [ DATA_W-1:0] beat;
  logic                      probe_bit;
  logic                      intake_var_rd_valid;
  logic        [  IDX_W-1:0] intake_var_rd_index;
  logic        [  CNT_W-1:0] intake_used;
  logic                      cur_col_valid;
  logic        [  COL_W-1:0] cur_col;
  logic        [  IDX_W-1:0] cur_col_var;

  // check clear
  logic                      clr_busy_r;
  logic                      clr_busy_nxt;
  logic        [  CNT_W-1:0] clr_index_r;
  logic        [  CNT_W-1:0] clr_index_nxt;

  // intake
  logic        [  IDX_W-1:0] var_index;
  logic                      var_erased;
  vstate_t                   init_state;
  logic        [  CNT_W-1:0] erased_r;
  logic        [  CNT_W-1:0] erased_source;
  logic                      intake_done;
  logic                      intake_drained;
  logic                      intake_bus_err;
  logic                      intake_ecc_err;
  logic                      fail_ce;
  logic                      fail_ue;

  // column lookups
  logic                      col_load_ok;
  logic                      lookup_busy;
  logic                      lookup_ecc_err;

  // check pipeline
  logic                      chk_clr_valid;
  logic                      chk_scan_valid;
  logic                      chk_scan_ready;
  logic        [  CNT_W-1:0] scan_index_r;
  logic        [  CNT_W-1:0] scan_index_nxt;
  logic                      chk_edge_valid;
  chk_edge_t                 chk_edge;
  logic                      chk_edge_ready;
  logic                      chk_push_valid;
  rec_t                      chk_push;
  logic                      chk_busy;
  logic                      chk_ce;
  logic                      chk_ue;

  // variable pipeline
  logic                      var_init_valid;
  logic                      var_res_ready;
  logic                      var_new_valid;
  rec_t                      var_new;
  logic        [    REC_W:0] rec_len;
  logic                      var_busy;
  logic                      var_ce;
  logic                      var_ue;
  logic                      var_err;

  // ripple queue
  logic                      push_room;
  logic                      pop_valid;
  rec_t                      pop_head;
  logic                      new_room;
  logic                      lk_valid;
  rec_t                      lk_head;
  logic                      lk_pop;
  logic                      queue_empty;
  logic                      queue_read_idle;
  logic                      queue_ce;
  logic                      queue_ue;
  logic                      queue_err;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  assign flush = i_start && (state_r == ST_IDLE);
  assign loc_run = (state_r == ST_LOCATE);
  assign binary = (i_job.kind != KIND_RS);
  assign stop = bus_err_r || ecc_err_r || abort_r;

  assign intake_idle = intake_done && !clr_busy_r && !lookup_busy && !chk_busy;

  assign peel_idle = queue_empty && !chk_busy && !var_busy && !lookup_busy;

  assign drain_idle = intake_drained && !lookup_busy
                      && !chk_busy && !var_busy && queue_read_idle
                      && !cur_busy && elim_idle && resid_idle && rsm_idle;

  assign cap_e = (erased_r > CNT_W'(ERASED_MAX));
  assign unresolved = erased_r - CNT_W'(rec_len) - CNT_W'(inact_r);

  always_comb begin
    state_nxt     = state_r;
    done_nxt      = 1'b0;
    stalled_nxt   = stalled_r;
    cap_inact_nxt = cap_inact_r;
    elim_go       = 1'b0;
    elim_cut      = 1'b0;
    resid_go      = 1'b0;
    loc_go        = 1'b0;
    unique case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt     = ST_INTAKE;
          stalled_nxt   = 1'b0;
          cap_inact_nxt = 1'b0;
        end else if (i_locate) begin
          state_nxt = ST_LOCATE;
          loc_go    = 1'b1;
        end
      end
      ST_INTAKE: begin
        if (stop) begin
          state_nxt = ST_DRAIN;
        end else if (mode_elim_r) begin
          state_nxt = ST_RESUME;
        end else if (intake_idle && !binary) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end else if (intake_idle) begin
          state_nxt = ST_SCAN;
        end
      end
      ST_SCAN: begin
        if (stop) begin
          state_nxt = ST_DRAIN;
        end else if ((scan_index_r == i_job.m) && !chk_busy) begin
          state_nxt = ST_PEEL;
        end
      end
      ST_PEEL: begin
        if (stop) begin
          state_nxt = ST_DRAIN;
        end else if (peel_idle) begin
          if (unresolved == '0 || cap_e) begin
            if (inact_r == '0 && i_job.flags.check) begin
              state_nxt   = ST_RESID;
              resid_go    = 1'b1;
              stalled_nxt = (unresolved != '0);
            end else if (inact_r == '0) begin
              state_nxt   = ST_IDLE;
              done_nxt    = 1'b1;
              stalled_nxt = (unresolved != '0);
            end else begin
              state_nxt = ST_ELIM;
              elim_go   = 1'b1;
            end
          end else if (inact_r == INACT_W'(INACT_MAX)) begin
            state_nxt     = ST_ELIM;
            elim_go       = 1'b1;
            elim_cut      = 1'b1;
            cap_inact_nxt = 1'b1;
            stalled_nxt   = 1'b1;
          end else begin
            state_nxt = ST_CURSOR;
          end
        end
      end
      ST_CURSOR: begin
        if (stop) begin
          state_nxt = ST_DRAIN;
        end else if (hit_r && !cur_busy) begin
          state_nxt = ST_INACT;
        end
      end
      ST_INACT: begin
        if (stop) begin
          state_nxt = ST_DRAIN;
        end else if (inact_go) begin
          state_nxt = ST_PEEL;
        end
      end
      ST_ELIM: begin
        if (stop) begin
          state_nxt = ST_DRAIN;
        end else if (elim_done && i_job.flags.check) begin
          state_nxt = ST_RESID;
          resid_go  = 1'b1;
        end else if (elim_done) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end
      end
      ST_RESID: begin
        if (stop) begin
          state_nxt = ST_DRAIN;
        end else if (resid_done) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end
      end
      ST_RESUME: begin
        if (stop) begin
          state_nxt = ST_DRAIN;
        end else if (rsm_done) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end
      end
      ST_LOCATE: begin
        if (loc_done) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end
      end
      ST_DRAIN: begin
        if (drain_idle) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end
      end
    endcase
  end

  // Errors are only taken while a structure phase runs, so a data-phase read
  // cannot fail the next job. A location phase keeps its own error, because
  // the phase result stays valid until the next start.
  always_comb begin
    bus_err_nxt = bus_err_r;
    ecc_err_nxt = ecc_err_r;
    if (flush) begin
      bus_err_nxt = 1'b0;
      ecc_err_nxt = 1'b0;
    end else if ((state_r != ST_IDLE) && !loc_run) begin
      if (intake_bus_err) begin
        bus_err_nxt = 1'b1;
      end
      if (intake_ecc_err
          || lookup_ecc_err
          || chk_ue || var_err || queue_err || elim_err || i_inact_err
          || cur_ecc_err || resid_err || rsm_err) begin
        ecc_err_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      done_r      <= 1'b0;
      stalled_r   <= 1'b0;
      bus_err_r   <= 1'b0;
      ecc_err_r   <= 1'b0;
      abort_r     <= 1'b0;
      cap_inact_r <= 1'b0;
      elim_ran_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r <= done_nxt;
      stalled_r <= stalled_nxt;
      bus_err_r <= bus_err_nxt;
      ecc_err_r <= ecc_err_nxt;
      abort_r <= !flush && !loc_go && (abort_r || (i_abort && (state_r != ST_IDLE) && !loc_run));
      cap_inact_r <= cap_inact_nxt;
      elim_ran_r <= !flush && (elim_ran_r || elim_go);
    end
  end

  // ==========================================================================
  // Inactivation
  // ==========================================================================

  assign inact_go = (state_r == ST_INACT) && !stop && unit_ready && col_load_ok;

  pen_peel_cursor u_cursor (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
      .i_scan      ((state_r == ST_CURSOR) && !stop),
      .i_n         (i_job.n),
      .o_read      (cur_read),
      .o_read_index(cur_index),
      .i_word      (var_ext_rsp),
      .i_word_ecc  (var_ext_ecc),
      .o_hit       (hit_r),
      .o_busy      (cur_busy),
      .o_ecc_err   (cur_ecc_err),
      .i_take      (inact_go),
      .i_rec_len   (rec_len),
      .o_var       (hit_index_r),
      .o_state     (inact_state),
      .o_unit      (unit_cmd),
      .o_inact     (inact_r),
      .o_rec_first (rec_first_r),
      .o_col_valid (cur_col_valid),
      .o_col       (cur_col),
      .o_col_var   (cur_col_var)
  );

  assign col_valid     = cur_col_valid || rsm_col_valid;
  assign o_col_valid   = col_valid && i_rst_n;
  assign o_col         = rsm_run ? rsm_col : cur_col;
  assign o_col_var     = rsm_run ? '0 : cur_col_var;

  // ==========================================================================
  // Check clear, one word of every bank a cycle
  // ==========================================================================

  assign chk_clr_valid = clr_busy_r && !stop;

  always_comb begin
    clr_busy_nxt  = clr_busy_r;
    clr_index_nxt = clr_index_r;
    if (flush) begin
      clr_busy_nxt  = binary && !elim_image;
      clr_index_nxt = '0;
    end else if (clr_busy_r) begin
      clr_index_nxt = clr_index_r + 1'b1;
      if (stop || (clr_index_r == ((i_job.m - 1'b1) >> CHK_BANK_W))) begin
        clr_busy_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clr_busy_r  <= 1'b0;
      clr_index_r <= '0;
    end else begin
      clr_busy_r  <= clr_busy_nxt;
      clr_index_r <= clr_index_nxt;
    end
  end

  // ==========================================================================
  // Intake
  // ==========================================================================

  pen_peel_intake #(
      .SEGS(SEGS)
  ) u_intake (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job           (i_job),
      .i_flush         (flush),
      .i_run           ((state_r == ST_INTAKE) && !mode_elim_r),
      .i_stop          (stop),
      .i_room          (!binary || col_load_ok),
      .i_erasures      (mode_eras_r),
      .o_beat_valid    (beat_valid),
      .o_beat          (beat),
      .i_beat_take     (rsm_beat_take),
      .o_rd_req_valid  (o_rd_req_valid),
      .o_rd_req        (o_rd_req),
      .i_rd_req_ready  (i_rd_req_ready),
      .i_rd_rsp_valid  (i_rd_rsp_valid),
      .i_rd_rsp        (i_rd_rsp),
      .o_rd_rsp_ready  (o_rd_rsp_ready),
      .i_crc_fail_valid(i_crc_fail_valid || loc_set_valid),
      .i_crc_fail_seg  (loc_set_valid ? loc_set_seg : i_crc_fail_seg),
      .i_clear_valid   (vs_wr_keep && !i_job.crc_erase),
      .i_clear_seg     (i_vs_wr_index),
      .i_probe_valid   (rsm_fail_rd_valid || fail_merge),
      .i_probe_seg     (fail_merge ? i_var_req : rsm_fail_rd_index),
      .o_probe_bit     (probe_bit),
      .o_var_rd_valid  (intake_var_rd_valid),
      .o_var_rd_index  (intake_var_rd_index),
      .i_var_rsp       (var_ext_rsp),
      .i_var_rsp_ecc   (var_ext_ecc),
      .o_used          (intake_used),
      .o_go            (var_init_valid),
      .o_index         (var_index),
      .o_erased_bit    (var_erased),
      .o_state         (init_state),
      .o_erased        (erased_r),
      .o_erased_source (erased_source),
      .o_done          (intake_done),
      .o_drained       (intake_drained),
      .o_bus_err       (intake_bus_err),
      .o_ecc_err       (intake_ecc_err),
      .o_ce            (fail_ce),
      .o_ue            (fail_ue)
  );

  // ==========================================================================
  // Column lookups
  // ==========================================================================

  pen_peel_lookup u_lookup (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_stop         (stop),
      .i_intake_valid ((var_init_valid && var_erased && binary) || resid_lk_valid),
      .i_intake_var   (resid_lk_valid ? resid_lk_var : var_index),
      .i_peel_valid   ((state_r == ST_PEEL) && lk_valid),
      .i_peel         (lk_head),
      .i_inact_valid  (inact_go),
      .i_inact_var    (hit_index_r),
      .i_slot         (i_job.profile),
      .o_load_ok      (col_load_ok),
      .o_peel_pop     (lk_pop),
      .o_col_req_valid(o_col_req_valid),
      .o_col_req      (o_col_req),
      .i_col_req_ready(i_col_req_ready),
      .i_col_rsp_valid(i_col_rsp_valid),
      .i_col_rsp      (i_col_rsp),
      .o_col_rsp_ready(o_col_rsp_ready),
      .o_edge_valid   (chk_edge_valid),
      .o_edge         (chk_edge),
      .i_edge_ready   (chk_edge_ready),
      .o_busy         (lookup_busy),
      .o_ecc_err      (lookup_ecc_err)
  );

  // ==========================================================================
  // Check state
  // ==========================================================================

  assign scan_any = (state_r == ST_SCAN) && !stop && (scan_index_r != i_job.m);
  assign chk_scan_valid = scan_any || elim_chk_valid || resid_chk_valid;

  always_comb begin
    chk_scan_op    = CHK_OP_SCAN;
    chk_scan_index = IDX_W'(scan_index_r);
    if (elim_chk_valid) begin
      chk_scan_op    = CHK_OP_READ;
      chk_scan_index = elim_chk_index;
    end else if (resid_chk_valid) begin
      chk_scan_op    = CHK_OP_LIST;
      chk_scan_index = resid_chk_index;
    end
  end

  always_comb begin
    scan_index_nxt = scan_index_r;
    if (flush) begin
      scan_index_nxt = '0;
    end else if (scan_any && chk_scan_ready) begin
      scan_index_nxt = scan_index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_index_r <= '0;
    end else begin
      scan_index_r <= scan_index_nxt;
    end
  end

  pen_peel_chk #(
      .CHKS(CHKS)
  ) u_chk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
      .i_clr_valid (chk_clr_valid),
      .i_clr_index (IDX_W'(clr_index_r)),
      .i_scan_valid(chk_scan_valid),
      .i_scan_op   (chk_scan_op),
      .i_scan_index(chk_scan_index),
      .o_scan_ready(chk_scan_ready),
      .i_mark_valid(mark_valid),
      .i_mark_index(mark_index),
      .o_read_valid(chk_read_valid),
      .o_read_index(chk_read_index),
      .o_read_state(chk_read_state),
      .i_edge_valid(chk_edge_valid),
      .i_edge      (chk_edge),
      .o_edge_ready(chk_edge_ready),
      .i_push_room (push_room),
      .o_push_valid(chk_push_valid),
      .o_push      (chk_push),
      .o_busy      (chk_busy),
      .o_ce        (chk_ce),
      .o_ue        (chk_ue)
  );

  // ==========================================================================
  // Variable state
  // ==========================================================================

  // The inactivation and the elimination walks use the intake write port
  // and the data-phase read port while the phase runs.
  always_comb begin
    var_init_any   = var_init_valid || inact_go || elim_var_wr_valid || rsm_var_wr_valid || vs_wr_valid_r;
    var_init_index = IDX_W'(var_index);
    var_init_word = init_state;
    if (inact_go) begin
      var_init_index = hit_index_r;
      var_init_word  = inact_state;
    end else if (elim_var_wr_valid) begin
      var_init_index = elim_var_wr_index;
      var_init_word  = elim_var_wr_state;
    end else if (rsm_var_wr_valid) begin
      var_init_index = rsm_var_wr_index;
      var_init_word  = rsm_var_wr_state;
    end else if (vs_wr_valid_r) begin
      var_init_index = vs_wr_index_r;
      var_init_word  = vs_wr_r;
    end
  end

  assign var_ext_valid = (i_var_req_valid && o_var_req_ready) || cur_read || elim_var_rd_valid
                         || resid_var_rd_valid || loc_var_rd_valid || intake_var_rd_valid
                         || rsm_var_rd_valid;

  always_comb begin
    var_ext_index = i_var_req;
    if (intake_var_rd_valid) begin
      var_ext_index = intake_var_rd_index;
    end else if (rsm_var_rd_valid) begin
      var_ext_index = rsm_var_rd_index;
    end else if (cur_read) begin
      var_ext_index = cur_index;
    end else if (elim_var_rd_valid) begin
      var_ext_index = elim_var_rd_index;
    end else if (resid_var_rd_valid) begin
      var_ext_index = resid_var_rd_index;
    end else if (loc_var_rd_valid) begin
      var_ext_index = loc_var_rd_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      var_int_s1_r <= 1'b0;
      var_int_s2_r <= 1'b0;
    end else begin
      var_int_s1_r <= cur_read || elim_var_rd_valid || resid_var_rd_valid || loc_var_rd_valid
                      || intake_var_rd_valid || rsm_var_rd_valid;
      var_int_s2_r <= var_int_s1_r;
    end
  end

  pen_peel_var #(
      .SEGS(SEGS)
  ) u_var (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_init_valid   (var_init_any),
      .i_init_index   (var_init_index),
      .i_init_state   (var_init_word),
      .i_res_valid    (pop_valid && !stop),
      .i_res          (pop_head),
      .o_res_ready    (var_res_ready),
      .i_room         (new_room),
      .i_zero_vec     (inact_r == '0),
      .o_new_valid    (var_new_valid),
      .o_new          (var_new),
      .o_rec_len      (rec_len),
      .i_cut_valid    (elim_go && elim_cut),
      .i_cut_len      (rec_first_r),
      .i_ext_valid    (var_ext_valid),
      .i_ext_index    (var_ext_index),
      .o_ext_rsp_valid(var_ext_rsp_valid),
      .o_ext_rsp      (var_ext_rsp),
      .o_ext_rsp_ecc  (var_ext_ecc),
      .o_busy         (var_busy),
      .o_ce           (var_ce),
      .o_ue           (var_ue),
      .o_err          (var_err)
  );

  assign o_var_req_ready = (state_r == ST_IDLE) && !i_vs_wr_valid && !vs_wr_valid_r && i_rst_n;
  assign o_var_rsp_valid = var_ext_rsp_valid && !var_int_s2_r;

  // With i_var_failed a read also takes the failed-segment bit of its
  // segment, through the probe port of the store, which is free while the
  // unit is idle. Both RAMs answer two cycles later.
  assign fail_merge = i_var_failed && i_var_req_valid && o_var_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_merge_s1_r <= 1'b0;
      fail_merge_s2_r <= 1'b0;
    end else begin
      fail_merge_s1_r <= fail_merge;
      fail_merge_s2_r <= fail_merge_s1_r;
    end
  end

  always_comb begin
    o_var_rsp        = var_ext_rsp;
    o_var_rsp.erased = var_ext_rsp.erased || (fail_merge_s2_r && probe_bit);
  end

  assign o_var_rsp_ecc = (var_ext_ecc && !var_int_s2_r) || (fail_merge_s2_r && fail_ue);

  // ==========================================================================
  // Ripple queue and record RAM
  // ==========================================================================

  pen_peel_queue #(
      .RECORDS(RECORDS)
  ) u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_state        (state_r),
      .i_flush        (flush),
      .i_err          (stop),
      .o_empty        (queue_empty),
      .o_read_idle    (queue_read_idle),
      .i_push_valid   (chk_push_valid),
      .i_push         (chk_push),
      .o_push_room    (push_room),
      .o_pop_valid    (pop_valid),
      .o_pop          (pop_head),
      .i_pop_ready    (var_res_ready),
      .i_new_valid    (var_new_valid),
      .i_new          (var_new),
      .o_new_room     (new_room),
      .o_lk_valid     (lk_valid),
      .o_lk           (lk_head),
      .i_lk_pop       (lk_pop),
      .i_list_valid   (list_valid || rsm_list_valid),
      .i_list_addr    (rsm_run ? rsm_list_addr : list_addr),
      .i_list         (rsm_run ? rsm_list : list_entry),
      .i_rec_req_valid(rec_ext_valid),
      .i_rec_req      (rec_ext_index),
      .o_rec_req_ready(rec_ext_ready),
      .o_rec_rsp_valid(rec_ext_rsp_valid),
      .o_rec_rsp      (o_rec_rsp),
      .o_rec_rsp_ecc  (o_rec_rsp_ecc),
      .o_ce           (queue_ce),
      .o_ue           (queue_ue),
      .o_err          (queue_err)
  );

  always_comb begin
    rec_ext_valid = i_rec_req_valid;
    rec_ext_index = i_rec_req;
    if (state_r == ST_ELIM) begin
      rec_ext_valid = elim_rec_valid;
      rec_ext_index = elim_rec_index;
    end else if (rsm_run) begin
      rec_ext_valid = rsm_rec_valid;
      rec_ext_index = rsm_rec_index;
    end else if (loc_run) begin
      rec_ext_valid = loc_rec_valid;
      rec_ext_index = loc_rec_index;
    end
  end

  assign o_rec_req_ready = rec_ext_ready && (state_r == ST_IDLE);
  assign o_rec_rsp_valid = rec_ext_rsp_valid && !rec_int_s2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_int_s1_r <= 1'b0;
      rec_int_s2_r <= 1'b0;
    end else begin
      rec_int_s1_r <= elim_rec_valid || loc_rec_valid || rsm_rec_valid;
      rec_int_s2_r <= rec_int_s1_r;
    end
  end

  // ==========================================================================
  // Elimination walks
  // ==========================================================================

  pen_peel_elim u_elim (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_go           (elim_go),
      .i_cut          (elim_cut),
      .i_stop         (stop),
      .i_slot         (i_job.profile),
      .i_m            (i_job.m),
      .i_rec_first    (rec_first_r),
      .i_rec_len      (rec_len),
      .i_inact        (inact_r),
      .o_done         (elim_done),
      .o_idle         (elim_idle),
      .o_err          (elim_err),
      .o_resolved     (elim_resolved),
      .o_rank         (elim_rank),
      .i_unit_valid   (inact_go),
      .i_unit         (unit_cmd),
      .o_unit_ready   (unit_ready),
      .o_rec_valid    (elim_rec_valid),
      .o_rec_index    (elim_rec_index),
      .i_rec_rsp      (o_rec_rsp),
      .i_rec_rsp_ecc  (o_rec_rsp_ecc),
      .o_chk_valid    (elim_chk_valid),
      .o_chk_index    (elim_chk_index),
      .i_chk_ready    (chk_scan_ready),
      .i_chk_rsp_valid(chk_read_valid && (state_r == ST_ELIM)),
      .i_chk_rsp_index(chk_read_index),
      .i_chk_rsp      (chk_read_state),
      .o_var_rd_valid (elim_var_rd_valid),
      .o_var_rd_index (elim_var_rd_index),
      .i_var_rsp      (var_ext_rsp),
      .i_var_rsp_ecc  (var_ext_ecc),
      .o_var_wr_valid (elim_var_wr_valid),
      .o_var_wr_index (elim_var_wr_index),
      .o_var_wr_state (elim_var_wr_state),
      .o_row_req_valid(elim_row_req_valid),
      .o_row_req      (elim_row_req),
      .i_row_req_ready(i_row_req_ready),
      .i_row_rsp_valid(i_row_rsp_valid && !loc_run),
      .i_row_rsp      (i_row_rsp),
      .o_row_rsp_ready(elim_row_rsp_ready),
      .o_cmd_valid    (elim_cmd_valid),
      .o_cmd          (elim_cmd),
      .i_cmd_ready    (i_cmd_ready && !loc_run),
      .i_inact_idle   (i_inact_idle),
      .i_rank         (i_rank),
      .i_test_valid   (i_test_valid && !mode_elim_r),
      .i_test         (i_test),
      .o_dq_valid     (elim_dq_valid),
      .o_dq_index     (elim_dq_index),
      .i_dq_rsp_valid (i_dq_rsp_valid),
      .i_dq_rsp       (i_dq_rsp)
  );

  // ==========================================================================
  // Residual checks of a CHECK phase
  // ==========================================================================

  pen_peel_resid u_resid (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_stop         (stop),
      .i_check        (i_job.flags.check),
      .i_snoop        (state_r == ST_ELIM),
      .i_dq_valid     (elim_dq_valid),
      .i_dq_index     (elim_dq_index),
      .i_dq_rsp_valid (i_dq_rsp_valid),
      .i_dq_rsp       (i_dq_rsp),
      .i_rank         (i_rank),
      .o_mark_valid   (mark_valid),
      .o_mark_index   (mark_index),
      .i_go           (resid_go),
      .i_rebuild      (cap_inact_r),
      .i_n            (i_job.n),
      .i_m            (i_job.m),
      .i_rec_len      (rec_len),
      .o_done         (resid_done),
      .o_idle         (resid_idle),
      .o_err          (resid_err),
      .o_residual     (residual),
      .o_var_rd_valid (resid_var_rd_valid),
      .o_var_rd_index (resid_var_rd_index),
      .i_var_rsp      (var_ext_rsp),
      .i_var_rsp_ecc  (var_ext_ecc),
      .o_lk_valid     (resid_lk_valid),
      .o_lk_var       (resid_lk_var),
      .i_lk_ok        (col_load_ok),
      .i_build_busy   (lookup_busy || chk_busy),
      .o_chk_valid    (resid_chk_valid),
      .o_chk_index    (resid_chk_index),
      .i_chk_ready    (chk_scan_ready),
      .i_chk_rsp_valid(chk_read_valid && (state_r == ST_RESID)),
      .i_chk_rsp_index(chk_read_index),
      .i_chk_rsp      (chk_read_state),
      .o_list_valid   (list_valid),
      .o_list_addr    (list_addr),
      .o_list         (list_entry)
  );

  // ==========================================================================
  // Location
  // ==========================================================================

  pen_peel_locate #(
      .SEGS(SEGS)
  ) u_locate (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (flush),
      .i_go            (loc_go),
      .i_abort         (i_abort),
      .i_slot          (i_job.profile),
      .i_n             (i_job.n),
      .i_rec_len       (rec_len),
      .i_rec_first     (rec_first_r),
      .i_residual      (residual),
      .i_inact         (inact_r),
      .i_rank          (elim_rank),
      .i_elim          (elim_ran_r && !cap_inact_r && !cap_e),
      .o_done          (loc_done),
      .o_loc           (o_loc),
      .i_chk_fail_valid(i_chk_fail_valid),
      .i_chk_fail_check(i_chk_fail_check),
      .o_rec_valid     (loc_rec_valid),
      .o_rec_index     (loc_rec_index),
      .i_rec_rsp       (o_rec_rsp),
      .i_rec_rsp_ecc   (o_rec_rsp_ecc),
      .o_var_rd_valid  (loc_var_rd_valid),
      .o_var_rd_index  (loc_var_rd_index),
      .i_var_rsp       (var_ext_rsp),
      .i_var_rsp_ecc   (var_ext_ecc),
      .o_row_req_valid (loc_row_req_valid),
      .o_row_req       (loc_row_req),
      .i_row_req_ready (i_row_req_ready),
      .i_row_rsp_valid (i_row_rsp_valid && loc_run),
      .i_row_rsp       (i_row_rsp),
      .o_row_rsp_ready (loc_row_rsp_ready),
      .o_cmd_valid     (loc_cmd_valid),
      .o_cmd           (loc_cmd),
      .i_cmd_ready     (i_cmd_ready && loc_run),
      .i_inact_idle    (i_inact_idle),
      .i_inact_err     (i_inact_err),
      .o_dq_valid      (loc_dq_valid),
      .o_dq_index      (loc_dq_index),
      .i_dq_rsp_valid  (i_dq_rsp_valid),
      .i_dq_rsp        (i_dq_rsp),
      .o_set_valid     (loc_set_valid),
      .o_set_seg       (loc_set_seg),
      .o_ce            (lab_ce),
      .o_ue            (lab_ue)
  );

  // ==========================================================================
  // Ports shared by the elimination walks and the location phase
  // ==========================================================================

  assign o_row_req_valid = elim_row_req_valid || loc_row_req_valid;
  assign o_row_req = loc_run ? loc_row_req : elim_row_req;
  assign o_row_rsp_ready = elim_row_rsp_ready || loc_row_rsp_ready;
  assign o_cmd_valid = loc_run ? loc_cmd_valid : (rsm_cmd_own ? rsm_cmd_valid : elim_cmd_valid);
  assign o_cmd = loc_run ? loc_cmd : (rsm_cmd_own ? rsm_cmd : elim_cmd);
  assign o_dq_valid = elim_dq_valid || loc_dq_valid || rsm_dq_valid;
  assign o_dq_index = loc_run ? loc_dq_index : (rsm_run ? rsm_dq_index : elim_dq_index);

  // ==========================================================================
  // State load and RESUME
  // ==========================================================================

  // A state load writes while the unit is idle. A CRC failure report takes
  // the failed-segment store first, and data-phase reads wait for the load.
  // The word is registered before it reaches the RAM, to keep the input port
  // off the path through the SEC-DED encoder, so a write is not taken in a
  // cycle that can leave the idle state.
  assign o_vs_wr_ready = (state_r == ST_IDLE) && !i_start && !i_locate && !i_crc_fail_valid
                         && i_rst_n;
  assign vs_wr_fire = i_vs_wr_valid && o_vs_wr_ready;

  // A word of a corrupted image can name a segment at or past n, or past
  // the RAM. It is taken and dropped, and the image CRC rejects the load.
  assign vs_wr_keep = vs_wr_fire && (CNT_W'(i_vs_wr_index) < i_job.n)
                      && (CNT_W'(i_vs_wr_index) < CNT_W'(SEGS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vs_wr_valid_r <= 1'b0;
    end else begin
      vs_wr_valid_r <= vs_wr_keep;
    end
  end

  always_ff @(posedge i_clk) begin
    if (vs_wr_fire) begin
      vs_wr_index_r <= i_vs_wr_index;
      vs_wr_r       <= i_vs_wr;
    end
  end

  assign elim_image = (i_job.opcode == OPC_RESUME) && (i_state_info.kind == STATE_ELIM) && binary;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_elim_r <= 1'b0;
      mode_eras_r <= 1'b0;
    end else if (flush) begin
      mode_elim_r <= elim_image;
      mode_eras_r <= (i_job.opcode == OPC_RESUME) && !elim_image;
    end
  end

  assign rsm_go = (state_r == ST_INTAKE) && mode_elim_r && !stop;
  assign rsm_run = (state_r == ST_RESUME);

  // Commands that the RESUME phase offered before a stop are still sent
  // while the unit drains
  assign rsm_cmd_own = rsm_run || ((state_r == ST_DRAIN) && mode_elim_r);

  pen_peel_resume u_resume (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_go           (rsm_go),
      .i_stop         (stop),
      .i_n            (i_job.n),
      .i_k            (i_job.k),
      .i_crc_erase    (i_job.crc_erase),
      .i_inact        (i_state_info.inactivations),
      .o_done         (rsm_done),
      .o_idle         (rsm_idle),
      .o_err          (rsm_err),
      .i_beat_valid   (beat_valid),
      .i_beat         (beat),
      .o_beat_take    (rsm_beat_take),
      .o_var_rd_valid (rsm_var_rd_valid),
      .o_var_rd_index (rsm_var_rd_index),
      .i_var_rsp      (var_ext_rsp),
      .i_var_rsp_ecc  (var_ext_ecc),
      .o_var_wr_valid (rsm_var_wr_valid),
      .o_var_wr_index (rsm_var_wr_index),
      .o_var_wr_state (rsm_var_wr_state),
      .o_fail_rd_valid(rsm_fail_rd_valid),
      .o_fail_rd_index(rsm_fail_rd_index),
      .i_fail_rsp     (probe_bit),
      .o_list_valid   (rsm_list_valid),
      .o_list_addr    (rsm_list_addr),
      .o_list         (rsm_list),
      .o_rec_rd_valid (rsm_rec_valid),
      .o_rec_rd_index (rsm_rec_index),
      .i_rec_rsp      (o_rec_rsp),
      .i_rec_rsp_ecc  (o_rec_rsp_ecc),
      .o_col_valid    (rsm_col_valid),
      .o_col          (rsm_col),
      .o_cmd_valid    (rsm_cmd_valid),
      .o_cmd          (rsm_cmd),
      .i_cmd_ready    (i_cmd_ready && rsm_cmd_own),
      .i_inact_idle   (i_inact_idle),
      .i_rank         (i_rank),
      .i_test_valid   (i_test_valid && mode_elim_r),
      .i_test         (i_test),
      .o_dq_valid     (rsm_dq_valid),
      .o_dq_index     (rsm_dq_index),
      .i_dq_rsp_valid (i_dq_rsp_valid),
      .i_dq_rsp       (i_dq_rsp),
      .o_sum          (rsm_sum),
      .o_erased       (rsm_erased),
      .o_erased_source(rsm_erased_source),
      .o_resolved     (rsm_resolved)
  );

  // ==========================================================================
  // Result and SEC-DED events
  // ==========================================================================

  assign o_done = done_r && i_rst_n;

  always_comb begin
    o_sum               = '0;
    o_sum.erased        = erased_r;
    o_sum.erased_source = erased_source;
    o_sum.resolved      = elim_ran_r ? elim_resolved : rec_len[CNT_W-1:0];
    o_sum.rec_len       = rec_len;
    o_sum.rec_first     = (inact_r == '0) ? rec_len : rec_first_r;
    o_sum.inactivations = inact_r;
    o_sum.rank          = elim_ran_r ? elim_rank : '0;
    o_sum.cap_erasures  = cap_e;
    o_sum.cap_inact     = cap_inact_r;
    o_sum.stalled       = stalled_r;
    o_sum.residual      = residual;
    o_sum.bus_error     = bus_err_r;
    o_sum.ecc_error     = ecc_err_r;
    if (mode_elim_r) begin
      o_sum.erased        = rsm_erased;
      o_sum.erased_source = rsm_erased_source;
      o_sum.resolved      = rsm_resolved;
      o_sum.rec_len       = '0;
      o_sum.rec_first     = '0;
      o_sum.inactivations = '0;
      o_sum.rank          = rsm_sum.new_pivots;
      o_sum.residual      = '0;
    end
  end

  always_comb begin
    o_resume_sum      = '0;
    o_resume_sum.used = intake_used;
    if (mode_elim_r) begin
      o_resume_sum = rsm_sum;
    end
    o_resume_sum.bus_error = bus_err_r;
    o_resume_sum.ecc_error = ecc_err_r;
  end

  assign o_ecc_ce = ECC_CNT_W'(chk_ce) + ECC_CNT_W'(var_ce) + ECC_CNT_W'(queue_ce)
                    + ECC_CNT_W'(fail_ce) + ECC_CNT_W'(lab_ce);
  assign o_ecc_ue = ECC_CNT_W'(chk_ue) + ECC_CNT_W'(var_ue) + ECC_CNT_W'(queue_ue)
                    + ECC_CNT_W'(fail_ue) + ECC_CNT_W'(lab_ue);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_job_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> i_job.n <= CNT_W'(SEGS) && i_job.m <= CNT_W'(CHKS) && i_job.m != '0);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_crc_fail_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crc_fail_valid |-> state_r == ST_IDLE);

  a_locate_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_locate |-> state_r == ST_IDLE && !i_start);

  a_chk_fail_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chk_fail_valid |-> state_r == ST_IDLE);

  a_one_row_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(elim_row_req_valid && loc_row_req_valid));

  a_one_query_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(elim_dq_valid && loc_dq_valid));

  a_set_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loc_set_valid |-> !i_crc_fail_valid);

  a_inact_only_binary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inact_go |-> binary && !cap_e);

  a_one_var_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {var_init_valid, inact_go, elim_var_wr_valid, rsm_var_wr_valid, vs_wr_valid_r}
  ));

  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vs_wr_fire || vs_wr_valid_r |-> state_r == ST_IDLE);

  a_load_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vs_wr_valid_r |-> CNT_W'(vs_wr_index_r) < i_job.n && CNT_W'(vs_wr_index_r) < CNT_W'(SEGS));

  a_load_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vs_wr_valid_r |-> !var_ext_valid);

  a_merge_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fail_merge |-> !rsm_fail_rd_valid && !i_crc_fail_valid && !loc_set_valid);

  a_merge_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fail_merge_s2_r |-> var_ext_rsp_valid && !var_int_s2_r);

  a_resume_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rsm_var_rd_valid || rsm_var_wr_valid || rsm_list_valid || rsm_rec_valid || rsm_dq_valid)
    |-> rsm_run);

  a_resume_cmd_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsm_cmd_valid |-> rsm_cmd_own);

  a_one_list_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(list_valid && rsm_list_valid));

  a_one_col_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cur_col_valid && rsm_col_valid));

  a_no_internal_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_IDLE |-> !cur_read && !elim_var_rd_valid && !elim_rec_valid && !resid_var_rd_valid
                           && !loc_var_rd_valid && !loc_rec_valid);

  a_one_var_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        cur_read,
        elim_var_rd_valid,
        resid_var_rd_valid,
        loc_var_rd_valid,
        intake_var_rd_valid,
        rsm_var_rd_valid
      }
  ));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_resolved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_len[CNT_W-1:0] <= erased_r);

endmodule
