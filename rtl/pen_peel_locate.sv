// ============================================================================
// pen_peel_locate.sv : location of a wrong received segment
// ============================================================================

module pen_peel_locate
  import pen_pkg::*;
  import pen_peel_pkg::*;
#(
    parameter int unsigned SEGS = SEG_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // sequencing
    input  logic                   i_start,
    input  logic                   i_go,
    input  logic                   i_abort,
    input  logic     [ PROF_W-1:0] i_slot,
    input  logic     [  CNT_W-1:0] i_n,
    input  logic     [    REC_W:0] i_rec_len,
    input  logic     [    REC_W:0] i_rec_first,
    input  logic     [  CNT_W-1:0] i_residual,
    input  logic     [INACT_W-1:0] i_inact,
    input  logic     [INACT_W-1:0] i_rank,
    input  logic                   i_elim,
    output logic                   o_done,
    output loc_res_t               o_loc,

    // failing residual checks of the data phase
    input logic             i_chk_fail_valid,
    input logic [IDX_W-1:0] i_chk_fail_check,

    // record reads
    output logic             o_rec_valid,
    output logic [REC_W-1:0] o_rec_index,
    input  rec_t             i_rec_rsp,
    input  logic             i_rec_rsp_ecc,

    // variable state reads
    output logic                o_var_rd_valid,
    output logic    [IDX_W-1:0] o_var_rd_index,
    // verilator lint_off UNUSEDSIGNAL
    // The compare needs the erased bit, and the label commands the ordinal.
    input  vstate_t             i_var_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                i_var_rsp_ecc,

    // row list lookups
    output logic    o_row_req_valid,
    output lk_req_t o_row_req,
    input  logic    i_row_req_ready,
    input  logic    i_row_rsp_valid,
    input  lk_rsp_t i_row_rsp,
    output logic    o_row_rsp_ready,

    // pen_inact and pen_dense
    output logic                    o_cmd_valid,
    output inact_cmd_t              o_cmd,
    input  logic                    i_cmd_ready,
    input  logic                    i_inact_idle,
    input  logic                    i_inact_err,
    output logic                    o_dq_valid,
    output logic        [COL_W-1:0] o_dq_index,
    input  logic                    i_dq_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The transform and the determined bit are for the data phase.
    input  dense_info_t             i_dq_rsp,
    // verilator lint_on UNUSEDSIGNAL

    // failed-segment store
    output logic             o_set_valid,
    output logic [IDX_W-1:0] o_set_seg,

    output logic o_ce,
    output logic o_ue
);

  localparam int unsigned SRC_DEPTH = 8;
  localparam int unsigned SRC_CNT_W = $clog2(SRC_DEPTH + 1);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_CNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned CMD_CNT_W = $clog2(CMD_DEPTH + 1);

  // Check or variable to visit, with its label where it is known already
  typedef struct packed {
    logic [IDX_W-1:0]   index;
    logic [IDX_W-1:0]   var_index;
    logic [LABEL_W-1:0] value;
  } src_t;

  // Row list whose variables take a label. A record row first reads the
  // label of its own variable, which it then skips.
  typedef struct packed {
    logic [IDX_W-1:0]   var_index;
    logic [LABEL_W-1:0] value;
    logic               read;
  } row_job_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // sequencing
  loc_step_e                  step_r;
  loc_step_e                  step_nxt;
  logic       [    CNT_W-1:0] walk_r;
  logic       [    CNT_W-1:0] walk_nxt;
  logic       [    CNT_W-1:0] walk_end_r;
  logic       [    CNT_W-1:0] walk_end_nxt;
  logic                       walk_done;
  logic                       walk_step;
  logic                       rec_step;
  logic                       dq_step;
  logic                       row_step;
  logic                       probe_step;
  logic                       running;
  logic                       abort_r;
  logic                       err_r;
  logic                       err_now;
  logic                       stop;
  logic                       src_end;
  logic                       probe_end;
  logic                       drain_idle;
  logic                       done_r;
  logic                       done_nxt;
  loc_res_t                   loc_r;
  loc_res_t                   loc_nxt;

  // clear
  logic                       clr_busy_r;
  logic       [    CNT_W-1:0] clr_index_r;

  // labels and target
  logic                       lab_req;
  logic                       lab_in_valid;
  logic       [    IDX_W-1:0] lab_in_check;
  logic                       lab_valid;
  logic       [    IDX_W-1:0] lab_check;
  logic                       lab_locate;
  logic       [  LABEL_W-1:0] lab_value;
  logic       [  LABEL_W-1:0] target_r;

  // sources
  logic                       src_issue;
  logic       [SRC_CNT_W-1:0] pend_r;
  logic       [SRC_CNT_W-1:0] pend_nxt;
  logic       [          1:0] resolve;
  logic                       rec_s1_r;
  logic                       rec_s2_r;
  logic                       dq_s1_r;
  logic                       src_push;
  src_t                       src_in;
  logic                       src_valid;
  src_t                       src_head;
  logic       [SRC_CNT_W-1:0] src_free;
  logic                       src_pop;

  // row lookups and their jobs
  logic                       row_load;
  logic                       row_req_valid_r;
  lk_req_t                    row_req_r;
  row_job_t                   job_in;
  logic                       job_valid;
  row_job_t                   job_head;
  logic       [JOB_CNT_W-1:0] job_free;
  logic                       job_pop;
  logic                       value_ok_r;
  logic       [  LABEL_W-1:0] value_r;
  logic                       read_pend_r;
  logic                       read_want;
  logic                       rd_for_job;
  logic                       head_ready;
  logic       [  LABEL_W-1:0] head_value;
  logic                       rsp_end;
  logic                       rsp_take;
  logic                       upd_want;
  logic                       row_skip;

  // label RAM
  logic                       lr_op_valid;
  lram_op_t                   lr_op;
  logic                       lr_ready;
  logic                       lr_rd_valid;
  logic       [  LABEL_W-1:0] lr_rd_value;
  logic                       lr_busy;
  logic                       lr_ue;

  // probes: variable state and label read together
  logic                       probe_src;
  logic                       probe_want;
  logic                       probe_issue;
  logic       [    IDX_W-1:0] probe_index;
  logic                       p1_r;
  logic                       p2_r;
  logic                       p3_r;
  logic       [    IDX_W-1:0] p1_index_r;
  logic       [    IDX_W-1:0] p2_index_r;
  logic       [    IDX_W-1:0] p3_index_r;
  logic                       p3_erased_r;
  logic       [   IORD_W-1:0] p3_ordinal_r;
  logic                       p3_ecc_r;
  logic       [CMD_CNT_W-1:0] probes;

  // commands
  logic                       cmd_push;
  inact_cmd_t                 cmd_in;
  logic       [CMD_CNT_W-1:0] cmd_free;
  logic                       cmd_empty;
  logic                       lsend_sent_r;
  logic                       lsend_seen_r;

  // compare
  logic                       cmp_valid_r;
  logic                       cmp_match_r;
  logic       [    IDX_W-1:0] cmp_index_r;
  logic       [          1:0] matches_r;
  logic       [    IDX_W-1:0] match_seg_r;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  assign running = (step_r != LS_IDLE);
  assign stop = abort_r || err_r;
  assign walk_done = (walk_r == walk_end_r);
  assign rec_step = (step_r == LS_RESID) || (step_r == LS_LABEL_REC) || (step_r == LS_WALK);
  assign dq_step = (step_r == LS_LABEL_COL) || (step_r == LS_SOURCE);
  assign walk_step = rec_step || dq_step;
  assign row_step = (step_r == LS_RESID) || (step_r == LS_SOURCE) || (step_r == LS_WALK);
  assign probe_step = (step_r == LS_LABEL_REC) || (step_r == LS_LABEL_COL);

  assign src_end = walk_done && (pend_r == '0) && !src_valid && !row_req_valid_r && !job_valid;
  assign probe_end = walk_done && (pend_r == '0) && !src_valid && !p1_r && !p2_r && !p3_r;

  assign drain_idle = (pend_r == '0) && !dq_s1_r && !row_req_valid_r && !job_valid && !p1_r
                      && !p2_r && !p3_r && !lr_busy && cmd_empty && i_inact_idle && !cmp_valid_r;

  always_comb begin
    step_nxt     = step_r;
    walk_nxt     = walk_r;
    walk_end_nxt = walk_end_r;
    done_nxt     = 1'b0;
    loc_nxt      = loc_r;
    if (src_issue || (probe_issue && (step_r == LS_COMPARE))) begin
      walk_nxt = (step_r == LS_WALK) ? walk_r - 1'b1 : walk_r + 1'b1;
    end
    if (i_go) begin
      step_nxt     = LS_RESID;
      walk_nxt     = CNT_W'(i_rec_len);
      walk_end_nxt = CNT_W'(i_rec_len) + i_residual;
      loc_nxt      = '0;
    end else if (i_start) begin
      loc_nxt = '0;
    end else if (running && (step_r != LS_DRAIN) && (step_r != LS_SET) && stop) begin
      // LS_SET marks the segment, so a stop there still reports it
      step_nxt = LS_DRAIN;
    end else begin
      unique case (step_r)
        LS_RESID: begin
          if (src_end && i_elim) begin
            step_nxt     = LS_LABEL_REC;
            walk_nxt     = CNT_W'(i_rec_first);
            walk_end_nxt = CNT_W'(i_rec_len);
          end else if (src_end) begin
            step_nxt     = LS_WALK;
            walk_nxt     = CNT_W'(i_rec_len);
            walk_end_nxt = '0;
          end
        end
        LS_LABEL_REC: begin
          if (probe_end) begin
            step_nxt     = LS_LABEL_COL;
            walk_nxt     = '0;
            walk_end_nxt = CNT_W'(i_inact);
          end
        end
        LS_LABEL_COL: begin
          if (probe_end) begin
            step_nxt = LS_LSEND;
          end
        end
        LS_LSEND: begin
          if (lsend_seen_r && cmd_empty && i_inact_idle) begin
            step_nxt     = LS_SOURCE;
            walk_nxt     = '0;
            walk_end_nxt = CNT_W'(i_rank);
          end
        end
        LS_SOURCE: begin
          if (src_end) begin
            step_nxt     = LS_WALK;
            walk_nxt     = CNT_W'(i_rec_len);
            walk_end_nxt = '0;
          end
        end
        LS_WALK: begin
          if (src_end) begin
            step_nxt     = LS_COMPARE;
            walk_nxt     = '0;
            walk_end_nxt = i_n;
          end
        end
        LS_COMPARE: begin
          if (walk_done && !p1_r && !p2_r && !p3_r && !cmp_valid_r) begin
            loc_nxt.seg = match_seg_r;
            if (matches_r == 2'd1) begin
              step_nxt      = LS_SET;
              loc_nxt.match = LOC_ONE;
            end else begin
              step_nxt      = LS_IDLE;
              done_nxt      = 1'b1;
              loc_nxt.match = (matches_r == 2'd0) ? LOC_NONE : LOC_MANY;
            end
          end
        end
        LS_SET: begin
          step_nxt = LS_IDLE;
          done_nxt = 1'b1;
        end
        LS_DRAIN: begin
          if (drain_idle) begin
            step_nxt          = LS_IDLE;
            done_nxt          = 1'b1;
            loc_nxt           = '0;
            loc_nxt.ecc_error = err_r && !abort_r;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Uncorrectable words of every RAM and row list that the phase reads
  assign err_now = (rec_s2_r && i_rec_rsp_ecc) || (p3_r && p3_ecc_r) || lr_ue
                   || (i_row_rsp_valid && rsp_take && i_row_rsp.ecc_error) || i_inact_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r     <= LS_IDLE;
      walk_r     <= '0;
      walk_end_r <= '0;
      done_r     <= 1'b0;
      loc_r      <= '0;
      abort_r    <= 1'b0;
      err_r      <= 1'b0;
    end else begin
      step_r     <= step_nxt;
      walk_r     <= walk_nxt;
      walk_end_r <= walk_end_nxt;
      done_r     <= done_nxt;
      loc_r      <= loc_nxt;
      abort_r    <= !i_go && (abort_r || (i_abort && running));
      err_r      <= !i_go && (err_r || (err_now && running));
    end
  end

  assign o_done = done_r;
  assign o_loc = loc_r;
  assign o_set_valid = (step_r == LS_SET);
  assign o_set_seg = loc_r.seg;

  // ==========================================================================
  // Clear, one word a cycle
  // ==========================================================================

  // The record and label reads of the residual rows start at once. Their
  // updates wait at the RAM port until the last word is cleared.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clr_busy_r  <= 1'b0;
      clr_index_r <= '0;
    end else if (i_go) begin
      clr_busy_r  <= 1'b1;
      clr_index_r <= '0;
    end else if (clr_busy_r) begin
      clr_index_r <= clr_index_r + 1'b1;
      if (stop || (clr_index_r == i_n - 1'b1)) begin
        clr_busy_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Labels and target
  // ==========================================================================

  // The data phase and the location phase never run together, so one
  // pipeline serves the failing checks and the residual rows. A failing
  // check can be reported a few cycles before the next i_start, so i_start
  // flushes the pipeline as it clears the target, to keep that label out of
  // the new target.
  assign lab_req = rec_s2_r && (step_r == LS_RESID) && !stop && !i_rec_rsp_ecc;
  assign lab_in_valid = i_chk_fail_valid || lab_req;
  assign lab_in_check = i_chk_fail_valid ? i_chk_fail_check : i_rec_rsp.chk_index;

  pen_peel_label u_label (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_start),
      .i_valid (lab_in_valid),
      .i_check (lab_in_check),
      .i_locate(!i_chk_fail_valid),
      .o_valid (lab_valid),
      .o_check (lab_check),
      .o_locate(lab_locate),
      .o_label (lab_value)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r <= '0;
    end else if (i_start) begin
      target_r <= '0;
    end else if (lab_valid && !lab_locate) begin
      target_r <= target_r ^ lab_value;
    end
  end

  // ==========================================================================
  // Sources: record entries and elimination results
  // ==========================================================================

  // A read is issued only with room in the source FIFO for it and every read
  // still on its way, because none of the answers can be held back.
  assign src_issue   = walk_step && !stop && !walk_done && (src_free > pend_r);

  assign o_rec_valid = src_issue && rec_step && i_rst_n;
  assign o_rec_index = REC_W'((step_r == LS_WALK) ? walk_r - 1'b1 : walk_r);
  assign o_dq_valid  = src_issue && dq_step && i_rst_n;
  assign o_dq_index  = COL_W'(walk_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_s1_r <= 1'b0;
      rec_s2_r <= 1'b0;
      dq_s1_r  <= 1'b0;
    end else begin
      rec_s1_r <= o_rec_valid;
      rec_s2_r <= rec_s1_r;
      dq_s1_r  <= o_dq_valid;
    end
  end

  always_comb begin
    src_push = 1'b0;
    src_in   = '0;
    resolve  = '0;
    if (lab_valid && lab_locate) begin
      resolve[0]   = 1'b1;
      src_push     = !stop;
      src_in.index = lab_check;
      src_in.value = lab_value;
    end
    if (rec_s2_r && !lab_req) begin
      resolve[1] = 1'b1;
      if (step_r != LS_RESID) begin
        src_push         = !stop && !i_rec_rsp_ecc;
        src_in.index     = i_rec_rsp.chk_index;
        src_in.var_index = i_rec_rsp.var_index;
      end
    end else if (dq_s1_r) begin
      resolve[1] = 1'b1;
      if (step_r == LS_SOURCE) begin
        src_push     = !stop;
        src_in.index = i_dq_rsp.src_check;
        src_in.value = i_dq_rsp.src_label;
      end else begin
        src_push         = !stop && i_dq_rsp.pivot;
        src_in.var_index = i_dq_rsp.var_index;
      end
    end
  end

  always_comb begin
    pend_nxt = pend_r + SRC_CNT_W'(src_issue) - SRC_CNT_W'(resolve[0]) - SRC_CNT_W'(resolve[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= pend_nxt;
    end
  end

  pen_fifo #(
      .WIDTH($bits(src_t)),
      .DEPTH(SRC_DEPTH)
  ) u_src_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_go || stop),
      .i_push (src_push),
      .i_data (src_in),
      .i_pop  (src_pop),
      .o_valid(src_valid),
      .o_data (src_head),
      .o_empty(),
      .o_full (),
      .o_free (src_free)
  );

  assign src_pop = row_load || (probe_issue && probe_src);

  // ==========================================================================
  // Row lookups
  // ==========================================================================

  assign row_load = src_valid && row_step && !stop && (!row_req_valid_r || i_row_req_ready)
                    && (job_free != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_req_valid_r <= 1'b0;
    end else if (row_load) begin
      row_req_valid_r <= 1'b1;
    end else if (i_row_req_ready) begin
      row_req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_load) begin
      row_req_r <= '{slot: i_slot, index: src_head.index};
    end
  end

  assign o_row_req_valid = row_req_valid_r && i_rst_n;
  assign o_row_req = row_req_r;

  assign job_in = '{
          var_index: src_head.var_index,
          value: src_head.value,
          read: (step_r == LS_WALK)
      };

  pen_fifo #(
      .WIDTH($bits(row_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_go),
      .i_push (row_load),
      .i_data (job_in),
      .i_pop  (job_pop),
      .o_valid(job_valid),
      .o_data (job_head),
      .o_empty(),
      .o_full (),
      .o_free (job_free)
  );

  // ==========================================================================
  // Row entries to label updates
  // ==========================================================================

  // A record row reads the label of its variable through the same ordered
  // port as the updates, so the read sees every update queued before it,
  // the one still in the write-back register included. The row's updates
  // wait for that value, which is taken straight from the read result in
  // the cycle it arrives.
  assign read_want = job_valid && job_head.read && !value_ok_r && !read_pend_r && !stop;
  assign rd_for_job = lr_rd_valid && read_pend_r;
  assign head_ready = !job_head.read || value_ok_r || rd_for_job;
  assign head_value = !job_head.read ? job_head.value : value_ok_r ? value_r : lr_rd_value;
  assign rsp_end = i_row_rsp.last || i_row_rsp.empty;

  // A row entry either updates a word or is passed over. The two are kept
  // in separate blocks, because the update request feeds the label RAM ready
  // that the take then waits for.
  assign row_skip = i_row_rsp.empty || i_row_rsp.ecc_error
                    || (job_head.read && (i_row_rsp.index == job_head.var_index));
  assign upd_want = i_row_rsp_valid && job_valid && !stop && head_ready && !row_skip;

  always_comb begin
    rsp_take = 1'b0;
    if (i_row_rsp_valid && job_valid) begin
      if (stop) begin
        rsp_take = 1'b1;
      end else if (head_ready) begin
        rsp_take = row_skip || lr_ready;
      end
    end
  end

  assign job_pop = i_row_rsp_valid && rsp_take && rsp_end;
  assign o_row_rsp_ready = rsp_take && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_ok_r  <= 1'b0;
      read_pend_r <= 1'b0;
    end else if (i_go) begin
      value_ok_r  <= 1'b0;
      read_pend_r <= 1'b0;
    end else begin
      value_ok_r  <= !job_pop && (value_ok_r || rd_for_job);
      read_pend_r <= (read_pend_r && !lr_rd_valid) || (read_want && lr_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_for_job) begin
      value_r <= lr_rd_value;
    end
  end

  // ==========================================================================
  // Label RAM
  // ==========================================================================

  assign probe_src   = probe_step && src_valid && (cmd_free > probes);
  assign probe_want  = !stop && (probe_src || ((step_r == LS_COMPARE) && !walk_done));
  assign probe_index = probe_step ? src_head.var_index : IDX_W'(walk_r);
  assign probe_issue = probe_want && lr_ready;

  always_comb begin
    lr_op_valid = probe_want || read_want || upd_want;
    lr_op       = '{kind: LR_READ, index: probe_index, value: '0};
    if (read_want) begin
      lr_op.index = job_head.var_index;
    end else if (upd_want) begin
      lr_op = '{kind: LR_UPDATE, index: i_row_rsp.index, value: head_value};
    end
  end

  pen_peel_lram #(
      .SEGS(SEGS)
  ) u_lram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_go),
      .i_clr_valid(clr_busy_r),
      .i_clr_index(IDX_W'(clr_index_r)),
      .i_op_valid (lr_op_valid),
      .i_op       (lr_op),
      .o_op_ready (lr_ready),
      .o_rd_valid (lr_rd_valid),
      .o_rd_value (lr_rd_value),
      .o_busy     (lr_busy),
      .o_ce       (o_ce),
      .o_ue       (lr_ue)
  );

  assign o_ue = lr_ue;

  // ==========================================================================
  // Probes
  // ==========================================================================

  // The variable state read leaves with the label read, and both answers are
  // registered to meet in the third cycle.
  assign o_var_rd_valid = probe_issue && i_rst_n;
  assign o_var_rd_index = probe_index;
  assign probes = CMD_CNT_W'(p1_r) + CMD_CNT_W'(p2_r) + CMD_CNT_W'(p3_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r <= 1'b0;
      p2_r <= 1'b0;
      p3_r <= 1'b0;
    end else begin
      p1_r <= probe_issue;
      p2_r <= p1_r;
      p3_r <= p2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_index_r   <= probe_index;
    p2_index_r   <= p1_index_r;
    p3_index_r   <= p2_index_r;
    p3_erased_r  <= i_var_rsp.erased;
    p3_ordinal_r <= IORD_W'(i_var_rsp.ordinal);
    p3_ecc_r     <= i_var_rsp_ecc;
  end

  // ==========================================================================
  // Commands
  // ==========================================================================

  always_comb begin
    cmd_push       = 1'b0;
    cmd_in         = '0;
    cmd_in.ordinal = p3_ordinal_r;
    cmd_in.label   = lr_rd_value;
    if (p3_r && probe_step) begin
      cmd_in.op = INACT_LABEL;
      cmd_push  = !stop && !p3_ecc_r;
    end else if ((step_r == LS_LSEND) && !lsend_sent_r) begin
      cmd_in.op = INACT_LSEND;
      cmd_push  = !stop && (cmd_free != '0);
    end
  end

  pen_fifo #(
      .WIDTH($bits(inact_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (cmd_push),
      .i_data (cmd_in),
      .i_pop  (o_cmd_valid && i_cmd_ready),
      .o_valid(o_cmd_valid),
      .o_data (o_cmd),
      .o_empty(cmd_empty),
      .o_full (),
      .o_free (cmd_free)
  );

  // pen_inact drops its idle in the cycle after it takes the LSEND, so idle
  // is looked at only from the cycle after the command FIFO empties.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lsend_sent_r <= 1'b0;
      lsend_seen_r <= 1'b0;
    end else if (i_go) begin
      lsend_sent_r <= 1'b0;
      lsend_seen_r <= 1'b0;
    end else begin
      lsend_sent_r <= lsend_sent_r || ((step_r == LS_LSEND) && cmd_push);
      lsend_seen_r <= lsend_sent_r && cmd_empty;
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
      matches_r   <= '0;
    end else begin
      cmp_valid_r <= p3_r && (step_r == LS_COMPARE) && !p3_ecc_r && !stop;
      if (i_go) begin
        matches_r <= '0;
      end else if (cmp_valid_r && cmp_match_r && (matches_r != 2'd2)) begin
        matches_r <= matches_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cmp_match_r <= !p3_erased_r && (lr_rd_value == target_r) && (target_r != '0);
    cmp_index_r <= p3_index_r;
    if (cmp_valid_r && cmp_match_r && (matches_r == 2'd0)) begin
      match_seg_r <= cmp_index_r;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_go_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_go |-> !running && !lr_busy && !clr_busy_r && (pend_r == '0) && !job_valid && cmd_empty);

  // The failing checks come from the data phase, never during location
  a_fail_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chk_fail_valid |-> !running && !lab_req);

  // Labels of the residual rows meet no other source answer
  a_one_src_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lab_valid && lab_locate && !stop |-> !(rec_s2_r && step_r != LS_RESID) && !dq_s1_r);

  a_src_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) src_push |-> src_free != '0);

  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_push |-> cmd_free != '0);

  a_dq_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dq_s1_r |-> i_dq_rsp_valid);

  a_probe_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p3_r |-> lr_rd_valid && !read_pend_r);

  a_row_rsp_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_rsp_valid |-> job_valid);

  a_row_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_req_valid && !i_row_req_ready |=> o_row_req_valid && $stable(
      o_row_req
  ));

  a_one_op_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {probe_want, read_want, upd_want}
  ));

  a_pend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r <= SRC_CNT_W'(SRC_DEPTH));

  a_set_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_set_valid |-> CNT_W'(o_set_seg) < i_n);

  a_matches_received :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done && o_loc.match != LOC_NONE |-> !o_loc.ecc_error);

  a_set_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_set_valid |=> o_done && (o_loc.match == LOC_ONE));

endmodule
