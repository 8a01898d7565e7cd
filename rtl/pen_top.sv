// ============================================================================
// pen_top.sv : Peniche-FEC erasure codec top level
// ============================================================================

module pen_top
  import pen_pkg::*;
#(
  parameter int unsigned SEGS    = SEG_MAX,
  parameter int unsigned CHKS    = CHK_MAX,
  parameter int unsigned EDGES   = EDGE_MAX,
  parameter int unsigned PTRS    = PTR_MAX,
  parameter int unsigned RECORDS = RECORD_MAX
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // APB4 slave
  input  logic                i_psel,
  input  logic                i_penable,
  input  logic                i_pwrite,
  input  logic [11:0]         i_paddr,
  input  logic [31:0]         i_pwdata,
  input  logic [3:0]          i_pstrb,
  input  logic [2:0]          i_pprot,
  output logic [31:0]         o_prdata,
  output logic                o_pready,
  output logic                o_pslverr,

  // AXI4 master, write address
  output logic [AXI_ID_W-1:0] o_awid,
  output logic [ADDR_W-1:0]   o_awaddr,
  output logic [7:0]          o_awlen,
  output logic [2:0]          o_awsize,
  output logic [1:0]          o_awburst,
  output logic [3:0]          o_awcache,
  output logic [2:0]          o_awprot,
  output logic                o_awvalid,
  input  logic                i_awready,

  // AXI4 master, write data
  output logic [DATA_W-1:0]   o_wdata,
  output logic [STRB_W-1:0]   o_wstrb,
  output logic                o_wlast,
  output logic                o_wvalid,
  input  logic                i_wready,

  // AXI4 master, write response
  input  logic [AXI_ID_W-1:0] i_bid,
  input  logic [1:0]          i_bresp,
  input  logic                i_bvalid,
  output logic                o_bready,

  // AXI4 master, read address
  output logic [AXI_ID_W-1:0] o_arid,
  output logic [ADDR_W-1:0]   o_araddr,
  output logic [7:0]          o_arlen,
  output logic [2:0]          o_arsize,
  output logic [1:0]          o_arburst,
  output logic [3:0]          o_arcache,
  output logic [2:0]          o_arprot,
  output logic                o_arvalid,
  input  logic                i_arready,

  // AXI4 master, read data
  input  logic [AXI_ID_W-1:0] i_rid,
  input  logic [DATA_W-1:0]   i_rdata,
  input  logic [1:0]          i_rresp,
  input  logic                i_rlast,
  input  logic                i_rvalid,
  output logic                o_rready,

  output logic                o_irq
);

  // ==========================================================================
  // Nets between units
  // ==========================================================================

  // register file and job queue
  cfg_t                                   cfg;
  jq_stat_t                               jq_stat;
  jq_evt_t                                jq_evt;
  logic [23:0]                            scrub_interval;

  // memory ports
  logic       [RD_PORTS-1:0]              rd_req_valid;
  rd_req_t    [RD_PORTS-1:0]              rd_req;
  logic       [RD_PORTS-1:0]              rd_req_ready;
  logic       [RD_PORTS-1:0]              rd_rsp_valid;
  rd_rsp_t    [RD_PORTS-1:0]              rd_rsp;
  logic       [RD_PORTS-1:0]              rd_rsp_ready;
  logic       [WR_PORTS-1:0]              wr_req_valid;
  wr_req_t    [WR_PORTS-1:0]              wr_req;
  logic       [WR_PORTS-1:0]              wr_req_ready;
  logic       [WR_PORTS-1:0]              wr_beat_valid;
  wr_beat_t   [WR_PORTS-1:0]              wr_beat;
  logic       [WR_PORTS-1:0]              wr_beat_ready;
  logic       [WR_PORTS-1:0]              wr_rsp_valid;
  wr_rsp_t                                wr_rsp;
  logic                                   axi_idle;
  logic       [1:0]                       bus_err_cnt;

  // profile loader
  logic                                   load_valid;
  load_cmd_t                              load_cmd;
  logic                                   load_ready;
  logic                                   load_done;
  outcome_e                               load_outcome;
  logic                                   load_abort;
  logic       [PROFILES-1:0]              slot_busy;
  logic       [PROFILES-1:0]              slot_lost;
  prof_info_t [PROFILES-1:0]              prof;
  logic       [PROFILES-1:0]              prof_valid;

  // list lookups
  logic                                   col_req_valid;
  lk_req_t                                col_req;
  logic                                   col_req_ready;
  logic                                   col_rsp_valid;
  lk_rsp_t                                col_rsp;
  logic                                   col_rsp_ready;
  logic                                   row_req_valid;
  lk_req_t                                row_req;
  logic                                   row_req_ready;
  logic                                   row_rsp_valid;
  lk_rsp_t                                row_rsp;
  logic                                   row_rsp_ready;
  logic                                   peel_row_req_valid;
  lk_req_t                                peel_row_req;
  logic                                   peel_row_rsp_ready;
  logic                                   sched_row_req_valid;
  lk_req_t                                sched_row_req;
  logic                                   sched_row_rsp_ready;

  // coding job control
  job_t                                   job;
  logic                                   datapath_abort;
  logic                                   peel_start;
  logic                                   peel_locate;
  logic                                   peel_done;
  peel_sum_t                              peel_sum;
  loc_res_t                               peel_loc;
  logic                                   sched_start;
  phase_e                                 sched_phase;
  logic                                   sched_failed;
  logic                                   sched_unknown;
  logic                                   sched_done;
  sched_res_t                             sched_res;
  logic                                   gfinv_start;
  logic                                   gfinv_locate;
  logic                                   gfinv_done;
  gfinv_res_t                             gfinv_res;
  loc_res_t                               gfinv_loc;
  logic                                   gfinv_mark_valid;
  logic       [IDX_W-1:0]                 gfinv_mark_seg;

  // RS table and recovery matrix
  logic                                   tab_req_valid;
  tab_req_t                               tab_req;
  logic                                   tab_req_ready;
  logic                                   tab_rsp_valid;
  tab_rsp_t                               tab_rsp;
  logic                                   m_req_valid;
  gfm_req_t                               m_req;
  logic                                   m_rsp_valid;
  gfm_rsp_t                               m_rsp;

  // record and variable state reads of the data phase
  logic                                   rec_req_valid;
  logic       [REC_W-1:0]                 rec_req;
  logic                                   rec_req_ready;
  logic                                   rec_rsp_valid;
  rec_t                                   rec_rsp;
  logic                                   rec_rsp_ecc;
  logic                                   var_req_valid;
  logic       [IDX_W-1:0]                 var_req;
  logic                                   var_req_ready;
  logic                                   var_rsp_valid;
  vstate_t                                var_rsp;
  logic                                   var_rsp_ecc;
  logic                                   var_failed;
  logic                                   sched_var_req_valid;
  logic       [IDX_W-1:0]                 sched_var_req;
  logic                                   gfinv_var_req_valid;
  logic       [IDX_W-1:0]                 gfinv_var_req;

  // coefficient vectors and dense elimination
  logic                                   inact_cmd_valid;
  inact_cmd_t                             inact_cmd;
  logic                                   inact_cmd_ready;
  logic                                   inact_idle;
  logic                                   inact_err;
  logic                                   dense_col_valid;
  logic       [COL_W-1:0]                 dense_col;
  logic       [IDX_W-1:0]                 dense_col_var;
  logic                                   dense_row_valid;
  gf2_vec_t                               dense_row;
  logic       [IDX_W-1:0]                 dense_row_check;
  logic                                   dense_row_ready;
  logic                                   dense_test_valid;
  gf2_vec_t                               dense_test_vec;
  logic       [IDX_W-1:0]                 dense_test_tag;
  logic                                   dense_test_ready;
  logic                                   dense_res_valid;
  dense_test_t                            dense_res;
  logic       [INACT_W-1:0]               dense_rank;
  logic                                   dense_idle;
  logic                                   label_valid;
  logic       [COL_W-1:0]                 label_col;
  logic       [LABEL_W-1:0]               label_value;
  logic                                   sched_owns_r;
  logic                                   dq_valid;
  logic       [COL_W-1:0]                 dq_index;
  logic                                   dq_rsp_valid;
  dense_info_t                            dq_rsp;
  logic                                   peel_dq_valid;
  logic       [COL_W-1:0]                 peel_dq_index;
  logic                                   sched_dq_valid;
  logic       [COL_W-1:0]                 sched_dq_index;

  // symbol operations
  logic                                   op_valid;
  xop_t                                   op;
  logic                                   op_ready;
  logic                                   xeng_done;
  xres_t                                  xeng_res;
  logic                                   xeng_crc_fail_valid;
  logic       [IDX_W-1:0]                 xeng_crc_fail_seg;
  logic                                   crc_fail_valid;
  logic       [IDX_W-1:0]                 crc_fail_seg;
  gf_syn_t                                xeng_syn;
  logic                                   check_failed;
  logic                                   chk_fail_valid;
  logic       [IDX_W-1:0]                 chk_fail_check;

  // SEC-DED events
  logic       [ECC_SRCS-1:0][ECC_CNT_W-1:0] ecc_ce;
  logic       [ECC_SRCS-1:0][ECC_CNT_W-1:0] ecc_ue;

  // state images
  logic                                   state_clear;
  logic                                   state_load;
  logic                                   state_save;
  state_save_cmd_t                        state_save_cmd;
  logic       [IDENT_W-1:0]               state_identity;
  logic                                   state_done;
  state_res_t                             state_res;
  state_info_t                            state_info;
  resume_sum_t                            resume_sum;
  logic                                   state_vs_wr_valid;
  logic       [IDX_W-1:0]                 state_vs_wr_index;
  vstate_t                                state_vs_wr;
  logic                                   state_vs_wr_ready;
  logic                                   state_var_req_valid;
  logic       [IDX_W-1:0]                 state_var_req;
  logic                                   state_vw_valid;
  logic       [IORD_W-1:0]                state_vw_ordinal;
  gf2_vec_t                               state_vw_vec;
  logic                                   state_vw_ready;
  logic                                   gfinv_owns_r;
  logic                                   state_owns_r;

  // vector reads of the RESUME data phase and the image write
  logic                                   vr_valid;
  logic       [IORD_W-1:0]                vr_ordinal;
  logic                                   vr_ready;
  logic                                   vr_rsp_valid;
  gf2_vec_t                               vr_rsp;
  logic                                   vr_rsp_ecc;
  logic                                   sched_vr_valid;
  logic       [IORD_W-1:0]                sched_vr_ordinal;
  logic                                   state_vr_valid;
  logic       [IORD_W-1:0]                state_vr_ordinal;

  // reduction and columns of pen_dense
  logic                                   red_valid;
  gf2_vec_t                               red_vec;
  logic                                   red_ready;
  logic                                   red_rsp_valid;
  gf2_vec_t                               red_rsp;
  logic                                   red_touched;
  gf2_vec_t                               dense_pivots;
  gf2_vec_t                               dense_free;



  for (genvar slot = 0; slot < PROFILES; slot++) begin : g_prof_valid
    assign prof_valid[slot] = prof[slot].valid;
  end

  // ==========================================================================
  // Register file
  // ==========================================================================

  pen_regs u_regs (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_psel           (i_psel),
    .i_penable        (i_penable),
    .i_pwrite         (i_pwrite),
    .i_paddr          (i_paddr),
    .i_pwdata         (i_pwdata),
    .i_pstrb          (i_pstrb),
    .i_pprot          (i_pprot),
    .o_prdata         (o_prdata),
    .o_pready         (o_pready),
    .o_pslverr        (o_pslverr),
    .o_cfg            (cfg),
    .i_jq_stat        (jq_stat),
    .i_jq_evt         (jq_evt),
    .i_prof_valid     (prof_valid),
    .i_ecc_ce         (ecc_ce),
    .i_ecc_ue         (ecc_ue),
    .i_bus_err_cnt    (bus_err_cnt),
    .o_scrub_interval (scrub_interval),
    .o_irq            (o_irq)
  );

  // ==========================================================================
  // Job queue
  // ==========================================================================

  pen_jobq u_jobq (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (cfg),
    .o_stat           (jq_stat),
    .o_evt            (jq_evt),
    .i_axi_idle       (axi_idle),
    .o_rd_req_valid   (rd_req_valid[RDP_DESC]),
    .o_rd_req         (rd_req[RDP_DESC]),
    .i_rd_req_ready   (rd_req_ready[RDP_DESC]),
    .i_rd_rsp_valid   (rd_rsp_valid[RDP_DESC]),
    .i_rd_rsp         (rd_rsp[RDP_DESC]),
    .o_rd_rsp_ready   (rd_rsp_ready[RDP_DESC]),
    .o_wr_req_valid   (wr_req_valid[WRP_CPL]),
    .o_wr_req         (wr_req[WRP_CPL]),
    .i_wr_req_ready   (wr_req_ready[WRP_CPL]),
    .o_wr_beat_valid  (wr_beat_valid[WRP_CPL]),
    .o_wr_beat        (wr_beat[WRP_CPL]),
    .i_wr_beat_ready  (wr_beat_ready[WRP_CPL]),
    .i_wr_rsp_valid   (wr_rsp_valid[WRP_CPL]),
    .i_wr_rsp         (wr_rsp),
    .o_load_valid     (load_valid),
    .o_load           (load_cmd),
    .i_load_ready     (load_ready),
    .i_load_done      (load_done),
    .i_load_outcome   (load_outcome),
    .o_load_abort     (load_abort),
    .o_slot_busy      (slot_busy),
    .i_prof           (prof),
    .i_slot_lost      (slot_lost),
    .o_job            (job),
    .o_abort          (datapath_abort),
    .o_peel_start     (peel_start),
    .o_peel_locate    (peel_locate),
    .i_peel_done      (peel_done),
    .i_peel_sum       (peel_sum),
    .i_peel_loc       (peel_loc),
    .o_gfinv_start    (gfinv_start),
    .o_gfinv_locate   (gfinv_locate),
    .i_gfinv_done     (gfinv_done),
    .i_gfinv_res      (gfinv_res),
    .i_gfinv_loc      (gfinv_loc),
    .o_sched_start    (sched_start),
    .o_sched_phase    (sched_phase),
    .o_sched_failed   (sched_failed),
    .o_sched_unknown  (sched_unknown),
    .i_sched_done     (sched_done),
    .i_sched_res      (sched_res),
    .o_state_clear    (state_clear),
    .o_state_load     (state_load),
    .o_state_save     (state_save),
    .o_state_save_cmd (state_save_cmd),
    .o_state_identity (state_identity),
    .i_state_done     (state_done),
    .i_state_res      (state_res),
    .i_state_info     (state_info),
    .i_resume_sum     (resume_sum)
  );

  // ==========================================================================
  // AXI master
  // ==========================================================================

  pen_axi u_axi (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rd_req_valid  (rd_req_valid),
    .i_rd_req        (rd_req),
    .o_rd_req_ready  (rd_req_ready),
    .o_rd_rsp_valid  (rd_rsp_valid),
    .o_rd_rsp        (rd_rsp),
    .i_rd_rsp_ready  (rd_rsp_ready),
    .i_wr_req_valid  (wr_req_valid),
    .i_wr_req        (wr_req),
    .o_wr_req_ready  (wr_req_ready),
    .i_wr_beat_valid (wr_beat_valid),
    .i_wr_beat       (wr_beat),
    .o_wr_beat_ready (wr_beat_ready),
    .o_wr_rsp_valid  (wr_rsp_valid),
    .o_wr_rsp        (wr_rsp),
    .o_awid          (o_awid),
    .o_awaddr        (o_awaddr),
    .o_awlen         (o_awlen),
    .o_awsize        (o_awsize),
    .o_awburst       (o_awburst),
    .o_awcache       (o_awcache),
    .o_awprot        (o_awprot),
    .o_awvalid       (o_awvalid),
    .i_awready       (i_awready),
    .o_wdata         (o_wdata),
    .o_wstrb         (o_wstrb),
    .o_wlast         (o_wlast),
    .o_wvalid        (o_wvalid),
    .i_wready        (i_wready),
    .i_bid           (i_bid),
    .i_bresp         (i_bresp),
    .i_bvalid        (i_bvalid),
    .o_bready        (o_bready),
    .o_arid          (o_arid),
    .o_araddr        (o_araddr),
    .o_arlen         (o_arlen),
    .o_arsize        (o_arsize),
    .o_arburst       (o_arburst),
    .o_arcache       (o_arcache),
    .o_arprot        (o_arprot),
    .o_arvalid       (o_arvalid),
    .i_arready       (i_arready),
    .i_rid           (i_rid),
    .i_rdata         (i_rdata),
    .i_rresp         (i_rresp),
    .i_rlast         (i_rlast),
    .i_rvalid        (i_rvalid),
    .o_rready        (o_rready),
    .o_idle          (axi_idle),
    .o_bus_err_cnt   (bus_err_cnt),
    .o_ecc_ce        (ecc_ce[ECC_AXI]),
    .o_ecc_ue        (ecc_ue[ECC_AXI])
  );

  // ==========================================================================
  // Profile memory
  // ==========================================================================

  pen_codemem #(
    .EDGES   (EDGES),
    .PTRS    (PTRS),
    .SCRUB_W (24)
  ) u_codemem (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_load_valid    (load_valid),
    .i_load          (load_cmd),
    .o_load_ready    (load_ready),
    .o_load_done     (load_done),
    .o_load_outcome  (load_outcome),
    .i_load_abort    (load_abort),
    .i_slot_busy     (slot_busy),
    .o_prof          (prof),
    .i_scrub_interval(scrub_interval),
    .o_slot_lost     (slot_lost),
    .o_rd_req_valid  (rd_req_valid[RDP_LOAD]),
    .o_rd_req        (rd_req[RDP_LOAD]),
    .i_rd_req_ready  (rd_req_ready[RDP_LOAD]),
    .i_rd_rsp_valid  (rd_rsp_valid[RDP_LOAD]),
    .i_rd_rsp        (rd_rsp[RDP_LOAD]),
    .o_rd_rsp_ready  (rd_rsp_ready[RDP_LOAD]),
    .i_col_req_valid (col_req_valid),
    .i_col_req       (col_req),
    .o_col_req_ready (col_req_ready),
    .o_col_rsp_valid (col_rsp_valid),
    .o_col_rsp       (col_rsp),
    .i_col_rsp_ready (col_rsp_ready),
    .i_row_req_valid (row_req_valid),
    .i_row_req       (row_req),
    .o_row_req_ready (row_req_ready),
    .o_row_rsp_valid (row_rsp_valid),
    .o_row_rsp       (row_rsp),
    .i_row_rsp_ready (row_rsp_ready),
    .i_tab_req_valid (tab_req_valid),
    .i_tab_req       (tab_req),
    .o_tab_req_ready (tab_req_ready),
    .o_tab_rsp_valid (tab_rsp_valid),
    .o_tab_rsp       (tab_rsp),
    .o_ecc_ce        (ecc_ce[ECC_CODEMEM]),
    .o_ecc_ue        (ecc_ue[ECC_CODEMEM]),
    .o_scrub_ce      (ecc_ce[ECC_SCRUB]),
    .o_scrub_ue      (ecc_ue[ECC_SCRUB])
  );

  // ==========================================================================
  // Binary structure phase
  // ==========================================================================

  // Row lookups: only one of the structure and data phases runs at a time, and
  // each keeps its valid and ready low while it is not running. The request
  // fields are selected by the phase last started rather than by the valids,
  // because each valid is gated with i_rst_n and the reset input would
  // otherwise reach the pointer adder of the row lookup.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_owns_r <= 1'b0;
    end else if (peel_start || peel_locate) begin
      sched_owns_r <= 1'b0;
    end else if (sched_start) begin
      sched_owns_r <= 1'b1;
    end
  end

  assign row_req_valid = peel_row_req_valid || sched_row_req_valid;
  assign row_req       = sched_owns_r ? sched_row_req : peel_row_req;
  assign row_rsp_ready = peel_row_rsp_ready || sched_row_rsp_ready;

  // Elimination queries are joined the same way, and both see the responses
  assign dq_valid = peel_dq_valid || sched_dq_valid;
  assign dq_index = sched_owns_r ? sched_dq_index : peel_dq_index;

  pen_peel #(
    .SEGS    (SEGS),
    .CHKS    (CHKS),
    .RECORDS (RECORDS)
  ) u_peel (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_job           (job),
    .i_start         (peel_start),
    .i_abort         (datapath_abort),
    .o_done          (peel_done),
    .o_sum           (peel_sum),
    .o_rd_req_valid  (rd_req_valid[RDP_ERAS]),
    .o_rd_req        (rd_req[RDP_ERAS]),
    .i_rd_req_ready  (rd_req_ready[RDP_ERAS]),
    .i_rd_rsp_valid  (rd_rsp_valid[RDP_ERAS]),
    .i_rd_rsp        (rd_rsp[RDP_ERAS]),
    .o_rd_rsp_ready  (rd_rsp_ready[RDP_ERAS]),
    .i_crc_fail_valid(crc_fail_valid),
    .i_crc_fail_seg  (crc_fail_seg),
    .i_locate        (peel_locate),
    .o_loc           (peel_loc),
    .i_chk_fail_valid(chk_fail_valid),
    .i_chk_fail_check(chk_fail_check),
    .o_col_req_valid (col_req_valid),
    .o_col_req       (col_req),
    .i_col_req_ready (col_req_ready),
    .i_col_rsp_valid (col_rsp_valid),
    .i_col_rsp       (col_rsp),
    .o_col_rsp_ready (col_rsp_ready),
    .i_rec_req_valid (rec_req_valid),
    .i_rec_req       (rec_req),
    .o_rec_req_ready (rec_req_ready),
    .o_rec_rsp_valid (rec_rsp_valid),
    .o_rec_rsp       (rec_rsp),
    .o_rec_rsp_ecc   (rec_rsp_ecc),
    .i_var_req_valid (var_req_valid),
    .i_var_req       (var_req),
    .o_var_req_ready (var_req_ready),
    .o_var_rsp_valid (var_rsp_valid),
    .o_var_rsp       (var_rsp),
    .o_var_rsp_ecc   (var_rsp_ecc),
    .i_var_failed    (var_failed),
    .o_row_req_valid (peel_row_req_valid),
    .o_row_req       (peel_row_req),
    .i_row_req_ready (row_req_ready),
    .i_row_rsp_valid (row_rsp_valid),
    .i_row_rsp       (row_rsp),
    .o_row_rsp_ready (peel_row_rsp_ready),
    .o_cmd_valid     (inact_cmd_valid),
    .o_cmd           (inact_cmd),
    .i_cmd_ready     (inact_cmd_ready),
    .i_inact_idle    (inact_idle),
    .i_inact_err     (inact_err),
    .o_col_valid     (dense_col_valid),
    .o_col           (dense_col),
    .o_col_var       (dense_col_var),
    .i_rank          (dense_rank),
    .i_test_valid    (dense_res_valid),
    .i_test          (dense_res),
    .o_dq_valid      (peel_dq_valid),
    .o_dq_index      (peel_dq_index),
    .i_dq_rsp_valid  (dq_rsp_valid),
    .i_dq_rsp        (dq_rsp),
    .i_vs_wr_valid   (state_vs_wr_valid),
    .i_vs_wr_index   (state_vs_wr_index),
    .i_vs_wr         (state_vs_wr),
    .o_vs_wr_ready   (state_vs_wr_ready),
    .i_state_info    (state_info),
    .o_resume_sum    (resume_sum),
    .o_ecc_ce        (ecc_ce[ECC_PEEL]),
    .o_ecc_ue        (ecc_ue[ECC_PEEL])
  );

  // ==========================================================================
  // RS inversion
  // ==========================================================================

  // pen_gfinv, pen_sched and the image write of pen_state share the variable
  // state port and never run at the same time. Responses go to all three,
  // and each takes only those of the reads it has out. The index comes from
  // the unit whose phase was started last, held in registers, because the
  // valids are gated with i_rst_n.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gfinv_owns_r <= 1'b0;
      state_owns_r <= 1'b0;
    end else if (gfinv_start) begin
      gfinv_owns_r <= 1'b1;
      state_owns_r <= 1'b0;
    end else if (state_save) begin
      gfinv_owns_r <= 1'b0;
      state_owns_r <= 1'b1;
    end else if (sched_start || peel_start) begin
      gfinv_owns_r <= 1'b0;
      state_owns_r <= 1'b0;
    end
  end

  assign var_req_valid = sched_var_req_valid || gfinv_var_req_valid || state_var_req_valid;

  // The writing pass of a failed job with a known erasure set also lists the
  // segments of the failed-segment store, because a data phase that was
  // stopped or failed leaves them out of the erased set of its attempt.
  assign var_failed = (sched_phase == PH_BITMAP) && sched_failed && !sched_unknown;

  always_comb begin
    if (state_owns_r) begin
      var_req = state_var_req;
    end else if (gfinv_owns_r) begin
      var_req = gfinv_var_req;
    end else begin
      var_req = sched_var_req;
    end
  end

  pen_gfinv u_gfinv (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_job           (job),
    .i_abort         (datapath_abort),
    .i_start         (gfinv_start),
    .i_locate        (gfinv_locate),
    .o_done          (gfinv_done),
    .o_res           (gfinv_res),
    .o_loc           (gfinv_loc),
    .i_syn           (xeng_syn),
    .o_mark_valid    (gfinv_mark_valid),
    .o_mark_seg      (gfinv_mark_seg),
    .o_var_req_valid (gfinv_var_req_valid),
    .o_var_req       (gfinv_var_req),
    .i_var_req_ready (var_req_ready),
    .i_var_rsp_valid (var_rsp_valid),
    .i_var_rsp       (var_rsp),
    .i_var_rsp_ecc   (var_rsp_ecc),
    .o_tab_req_valid (tab_req_valid),
    .o_tab_req       (tab_req),
    .i_tab_req_ready (tab_req_ready),
    .i_tab_rsp_valid (tab_rsp_valid),
    .i_tab_rsp       (tab_rsp),
    .i_m_req_valid   (m_req_valid),
    .i_m_req         (m_req),
    .o_m_rsp_valid   (m_rsp_valid),
    .o_m_rsp         (m_rsp),
    .o_ecc_ce        (ecc_ce[ECC_GFINV]),
    .o_ecc_ue        (ecc_ue[ECC_GFINV])
  );

  // ==========================================================================
  // Coefficient vectors and dense elimination
  // ==========================================================================

  pen_inact u_inact (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_start      (peel_start),
    .i_cmd_valid  (inact_cmd_valid),
    .i_cmd        (inact_cmd),
    .o_cmd_ready  (inact_cmd_ready),
    .o_row_valid  (dense_row_valid),
    .o_row        (dense_row),
    .o_row_check  (dense_row_check),
    .i_row_ready  (dense_row_ready),
    .o_test_valid (dense_test_valid),
    .o_test_vec   (dense_test_vec),
    .o_test_tag   (dense_test_tag),
    .i_test_ready (dense_test_ready),
    .o_lab_valid  (label_valid),
    .o_lab_col    (label_col),
    .o_lab        (label_value),
    .i_vw_valid     (state_vw_valid),
    .i_vw_ordinal   (state_vw_ordinal),
    .i_vw_vec       (state_vw_vec),
    .o_vw_ready     (state_vw_ready),
    .i_vr_valid     (vr_valid),
    .i_vr_ordinal   (vr_ordinal),
    .o_vr_ready     (vr_ready),
    .o_vr_rsp_valid (vr_rsp_valid),
    .o_vr_rsp       (vr_rsp),
    .o_vr_rsp_ecc   (vr_rsp_ecc),
    .i_dense_idle (dense_idle),
    .o_idle       (inact_idle),
    .o_err        (inact_err),
    .o_ecc_ce     (ecc_ce[ECC_INACT]),
    .o_ecc_ue     (ecc_ue[ECC_INACT])
  );

  pen_dense u_dense (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (peel_start),
    .i_col_valid    (dense_col_valid),
    .i_col          (dense_col),
    .i_col_var      (dense_col_var),
    .i_row_valid    (dense_row_valid),
    .i_row          (dense_row),
    .i_row_check    (dense_row_check),
    .o_row_ready    (dense_row_ready),
    .i_test_valid   (dense_test_valid),
    .i_test_vec     (dense_test_vec),
    .i_test_tag     (dense_test_tag),
    .o_test_ready   (dense_test_ready),
    .o_test_valid   (dense_res_valid),
    .o_test         (dense_res),
    .i_red_valid    (red_valid),
    .i_red_vec      (red_vec),
    .o_red_ready    (red_ready),
    .o_red_valid    (red_rsp_valid),
    .o_red_vec      (red_rsp),
    .o_red_touched  (red_touched),
    .o_rank         (dense_rank),
    .o_pivots       (dense_pivots),
    .o_free         (dense_free),
    .o_idle         (dense_idle),
    .i_lab_valid    (label_valid),
    .i_lab_col      (label_col),
    .i_lab          (label_value),
    .i_dq_valid     (dq_valid),
    .i_dq_index     (dq_index),
    .o_dq_rsp_valid (dq_rsp_valid),
    .o_dq_rsp       (dq_rsp)
  );

  // ==========================================================================
  // Data phase scheduler
  // ==========================================================================

  pen_sched u_sched (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_job           (job),
    .i_start         (sched_start),
    .i_phase         (sched_phase),
    .i_failed        (sched_failed),
    .i_unknown       (sched_unknown),
    .o_done          (sched_done),
    .o_res           (sched_res),
    .i_rs_ok         (gfinv_res.ok),
    .i_rs_residual   (gfinv_res.residual),
    .i_abort         (datapath_abort),
    .i_peel_sum      (peel_sum),
    .i_state_info    (state_info),
    .i_resume_sum    (resume_sum),
    .i_pivots        (dense_pivots),
    .o_rec_req_valid (rec_req_valid),
    .o_rec_req       (rec_req),
    .i_rec_req_ready (rec_req_ready),
    .i_rec_rsp_valid (rec_rsp_valid),
    .i_rec_rsp       (rec_rsp),
    .i_rec_rsp_ecc   (rec_rsp_ecc),
    .o_var_req_valid (sched_var_req_valid),
    .o_var_req       (sched_var_req),
    .i_var_req_ready (var_req_ready),
    .i_var_rsp_valid (var_rsp_valid),
    .i_var_rsp       (var_rsp),
    .i_var_rsp_ecc   (var_rsp_ecc),
    .o_dq_valid      (sched_dq_valid),
    .o_dq_index      (sched_dq_index),
    .i_dq_rsp_valid  (dq_rsp_valid),
    .i_dq_rsp        (dq_rsp),
    .o_row_req_valid (sched_row_req_valid),
    .o_row_req       (sched_row_req),
    .i_row_req_ready (row_req_ready),
    .i_row_rsp_valid (row_rsp_valid),
    .i_row_rsp       (row_rsp),
    .o_row_rsp_ready (sched_row_rsp_ready),
    .o_vr_valid      (sched_vr_valid),
    .o_vr_ordinal    (sched_vr_ordinal),
    .i_vr_ready      (vr_ready),
    .i_vr_rsp_valid  (vr_rsp_valid),
    .i_vr_rsp        (vr_rsp),
    .i_vr_rsp_ecc    (vr_rsp_ecc),
    .o_m_req_valid   (m_req_valid),
    .o_m_req         (m_req),
    .i_m_rsp_valid   (m_rsp_valid),
    .i_m_rsp         (m_rsp),
    .o_op_valid      (op_valid),
    .o_op            (op),
    .i_op_ready      (op_ready),
    .i_xdone         (xeng_done),
    .i_xres          (xeng_res),
    .i_check_failed  (check_failed)
  );

  // ==========================================================================
  // Symbol engine
  // ==========================================================================

  pen_xeng u_xeng (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_job           (job),
    .i_abort         (datapath_abort),
    .i_op_valid      (op_valid),
    .i_op            (op),
    .o_op_ready      (op_ready),
    .o_done          (xeng_done),
    .o_res           (xeng_res),
    .o_crc_fail_valid(xeng_crc_fail_valid),
    .o_crc_fail_seg  (xeng_crc_fail_seg),
    .o_check_failed  (check_failed),
    .o_chk_fail_valid(chk_fail_valid),
    .o_chk_fail_check(chk_fail_check),
    .o_syn           (xeng_syn),
    .o_rd_req_valid  (rd_req_valid[RDP_DATA]),
    .o_rd_req        (rd_req[RDP_DATA]),
    .i_rd_req_ready  (rd_req_ready[RDP_DATA]),
    .i_rd_rsp_valid  (rd_rsp_valid[RDP_DATA]),
    .i_rd_rsp        (rd_rsp[RDP_DATA]),
    .o_rd_rsp_ready  (rd_rsp_ready[RDP_DATA]),
    .o_wr_req_valid  (wr_req_valid[WRP_DATA]),
    .o_wr_req        (wr_req[WRP_DATA]),
    .i_wr_req_ready  (wr_req_ready[WRP_DATA]),
    .o_wr_beat_valid (wr_beat_valid[WRP_DATA]),
    .o_wr_beat       (wr_beat[WRP_DATA]),
    .i_wr_beat_ready (wr_beat_ready[WRP_DATA]),
    .i_wr_rsp_valid  (wr_rsp_valid[WRP_DATA]),
    .i_wr_rsp        (wr_rsp),
    .o_ecc_ce        (ecc_ce[ECC_XENG]),
    .o_ecc_ue        (ecc_ue[ECC_XENG])
  );

  // ==========================================================================
  // Failed-segment store
  // ==========================================================================

  // CRC failures of the data phase and segments located by the RS inversion
  // come in different phases, so they are simply joined
  assign crc_fail_valid = xeng_crc_fail_valid || gfinv_mark_valid;
  assign crc_fail_seg   = gfinv_mark_valid ? gfinv_mark_seg : xeng_crc_fail_seg;

  // ==========================================================================
  // State images
  // ==========================================================================

  // Vector reads of pen_sched and pen_state are joined as the variable state
  // requests are, with the ordinal of the unit that owns the port
  assign vr_valid   = sched_vr_valid || state_vr_valid;
  assign vr_ordinal = state_owns_r ? state_vr_ordinal : sched_vr_ordinal;

  pen_state u_state (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_job           (job),
    .i_identity      (state_identity),
    .i_abort         (datapath_abort),
    .i_clear         (state_clear),
    .i_load          (state_load),
    .i_save          (state_save),
    .i_save_cmd      (state_save_cmd),
    .i_peel_start    (peel_start),
    .i_gfinv_done    (gfinv_done),
    .i_gfinv_ok      (gfinv_res.ok),
    .o_done          (state_done),
    .o_res           (state_res),
    .o_info          (state_info),
    .o_rd_req_valid  (rd_req_valid[RDP_STATE]),
    .o_rd_req        (rd_req[RDP_STATE]),
    .i_rd_req_ready  (rd_req_ready[RDP_STATE]),
    .i_rd_rsp_valid  (rd_rsp_valid[RDP_STATE]),
    .i_rd_rsp        (rd_rsp[RDP_STATE]),
    .o_rd_rsp_ready  (rd_rsp_ready[RDP_STATE]),
    .o_wr_req_valid  (wr_req_valid[WRP_STATE]),
    .o_wr_req        (wr_req[WRP_STATE]),
    .i_wr_req_ready  (wr_req_ready[WRP_STATE]),
    .o_wr_beat_valid (wr_beat_valid[WRP_STATE]),
    .o_wr_beat       (wr_beat[WRP_STATE]),
    .i_wr_beat_ready (wr_beat_ready[WRP_STATE]),
    .i_wr_rsp_valid  (wr_rsp_valid[WRP_STATE]),
    .i_wr_rsp        (wr_rsp),
    .o_vs_wr_valid   (state_vs_wr_valid),
    .o_vs_wr_index   (state_vs_wr_index),
    .o_vs_wr         (state_vs_wr),
    .i_vs_wr_ready   (state_vs_wr_ready),
    .o_var_req_valid (state_var_req_valid),
    .o_var_req       (state_var_req),
    .i_var_req_ready (var_req_ready),
    .i_var_rsp_valid (var_rsp_valid),
    .i_var_rsp       (var_rsp),
    .i_var_rsp_ecc   (var_rsp_ecc),
    .o_vw_valid      (state_vw_valid),
    .o_vw_ordinal    (state_vw_ordinal),
    .o_vw_vec        (state_vw_vec),
    .i_vw_ready      (state_vw_ready),
    .o_vr_valid      (state_vr_valid),
    .o_vr_ordinal    (state_vr_ordinal),
    .i_vr_ready      (vr_ready),
    .i_vr_rsp_valid  (vr_rsp_valid),
    .i_vr_rsp        (vr_rsp),
    .i_vr_rsp_ecc    (vr_rsp_ecc),
    .o_red_valid     (red_valid),
    .o_red_vec       (red_vec),
    .i_red_ready     (red_ready),
    .i_red_rsp_valid (red_rsp_valid),
    .i_red_rsp       (red_rsp),
    .i_red_touched   (red_touched),
    .i_free          (dense_free)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_fail_sources_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(xeng_crc_fail_valid && gfinv_mark_valid));

  a_rs_locate_check_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gfinv_locate |-> job.flags.check && (job.kind == KIND_RS));

  a_var_port_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({sched_var_req_valid, gfinv_var_req_valid, state_var_req_valid}));

  a_var_req_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_owns_r || !state_var_req_valid) && (gfinv_owns_r || !gfinv_var_req_valid) &&
    (!(state_owns_r || gfinv_owns_r) || !sched_var_req_valid));

  a_vr_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_owns_r || !state_vr_valid) && (!state_owns_r || !sched_vr_valid));

  a_port_owners_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(state_owns_r && gfinv_owns_r));

  a_phase_starts_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({peel_start, gfinv_start, sched_start, state_save}));

  a_locate_check_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    peel_locate |-> job.flags.check && (job.kind == KIND_BINARY));

  a_row_req_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sched_owns_r || !sched_row_req_valid) && (!sched_owns_r || !peel_row_req_valid));

  a_dq_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sched_owns_r || !sched_dq_valid) && (!sched_owns_r || !peel_dq_valid));

  a_check_fail_check_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chk_fail_valid |-> job.flags.check);

  // Failed segments are read only by the writing pass of the bitmap, once
  // every one of them has been recorded
  a_failed_reads_in_bitmap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    var_failed && var_req_valid |->
      (jq_stat.job_phase == JP_BITMAP) && !state_owns_r && !gfinv_owns_r);

  a_failed_store_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    var_failed && (jq_stat.job_phase == JP_BITMAP) |-> !crc_fail_valid);

  // Memory traffic of the coding job within the phases that JOB_STATUS shows
  a_erasure_reads_in_structure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_req_valid[RDP_ERAS] || rd_rsp_valid[RDP_ERAS] |->
      (jq_stat.job_phase == JP_STRUCTURE) || (jq_stat.job_phase == JP_MARK));

  a_data_reads_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_req_valid[RDP_DATA] || rd_rsp_valid[RDP_DATA] |->
      (jq_stat.job_phase == JP_DATA) || (jq_stat.job_phase == JP_COMMIT));

  a_data_writes_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_req_valid[WRP_DATA] || wr_beat_valid[WRP_DATA] || wr_rsp_valid[WRP_DATA] |->
      (jq_stat.job_phase == JP_DATA) || (jq_stat.job_phase == JP_COMMIT) ||
      (jq_stat.job_phase == JP_BITMAP));

endmodule
