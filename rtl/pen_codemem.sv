// ============================================================================
// pen_codemem.sv : profile memory with loader and list lookups
// ============================================================================

module pen_codemem
  import pen_pkg::*;
#(
    parameter int unsigned EDGES   = EDGE_MAX,
    parameter int unsigned PTRS    = PTR_MAX,
    parameter int unsigned SCRUB_W = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    // profile loads
    input  logic                      i_load_valid,
    input  load_cmd_t                 i_load,
    output logic                      o_load_ready,
    output logic                      o_load_done,
    output outcome_e                  o_load_outcome,
    input  logic                      i_load_abort,
    input  logic       [PROFILES-1:0] i_slot_busy,
    output prof_info_t [PROFILES-1:0] o_prof,

    // scrubber
    input  logic [ SCRUB_W-1:0] i_scrub_interval,
    output logic [PROFILES-1:0] o_slot_lost,

    // image reads
    output logic    o_rd_req_valid,
    output rd_req_t o_rd_req,
    input  logic    i_rd_req_ready,
    input  logic    i_rd_rsp_valid,
    input  rd_rsp_t i_rd_rsp,
    output logic    o_rd_rsp_ready,

    // column lists
    input  logic    i_col_req_valid,
    input  lk_req_t i_col_req,
    output logic    o_col_req_ready,
    output logic    o_col_rsp_valid,
    output lk_rsp_t o_col_rsp,
    input  logic    i_col_rsp_ready,

    // row lists
    input  logic    i_row_req_valid,
    input  lk_req_t i_row_req,
    output logic    o_row_req_ready,
    output logic    o_row_rsp_valid,
    output lk_rsp_t o_row_rsp,
    input  logic    i_row_rsp_ready,

    // RS table words
    input  logic     i_tab_req_valid,
    input  tab_req_t i_tab_req,
    output logic     o_tab_req_ready,
    output logic     o_tab_rsp_valid,
    output tab_rsp_t o_tab_rsp,

    output logic [ECC_CNT_W-1:0] o_ecc_ce,
    output logic [ECC_CNT_W-1:0] o_ecc_ue,
    output logic [ECC_CNT_W-1:0] o_scrub_ce,
    output logic [ECC_CNT_W-1:0] o_scrub_ue
);

  localparam int unsigned EDGE_ABITS = $clog2(EDGES);
  localparam int unsigned PTR_ABITS = $clog2(PTRS);

  typedef enum logic [2:0] {
    OWN_NONE,
    OWN_COL,
    OWN_ROW,
    OWN_LOAD,
    OWN_SCRUB
  } owner_e;

  // ==========================================================================
  // Nets
  // ==========================================================================

  logic                        col_ptr_req;
  logic       [     PTR_W-1:0] col_ptr_addr;
  logic                        col_ptr_gnt;
  logic                        col_edge_req;
  logic       [    EDGE_W-1:0] col_edge_addr;
  logic                        row_ptr_req;
  logic       [     PTR_W-1:0] row_ptr_addr;
  logic                        row_ptr_gnt;
  logic                        row_edge_req;
  logic       [    EDGE_W-1:0] row_edge_addr;
  logic                        load_ptr_req;
  logic                        load_ptr_we;
  logic       [     PTR_W-1:0] load_ptr_addr;
  logic       [    EOFS_W-1:0] load_ptr_wdata;
  logic                        load_ptr_gnt;
  logic                        load_col_req;
  logic                        load_row_req;
  logic       [    EDGE_W-1:0] load_edge_addr;
  logic       [    EDGE_W-1:0] load_edge_wdata;
  logic                        load_col_gnt;
  logic                        load_row_gnt;

  logic                        scrub_ptr_req;
  logic                        scrub_col_req;
  logic                        scrub_row_req;
  logic                        scrub_we;
  logic       [    EDGE_W-1:0] scrub_addr;
  logic       [    EOFS_W-1:0] scrub_wdata;
  logic                        scrub_ptr_gnt;
  logic                        scrub_col_gnt;
  logic                        scrub_row_gnt;
  logic       [           1:0] scrub_col_rd_r;
  logic       [           1:0] scrub_row_rd_r;
  logic                        scrub_lost_valid;
  logic       [    PROF_W-1:0] scrub_lost_slot;

  logic                        ptr_req;
  logic                        ptr_we;
  logic       [ PTR_ABITS-1:0] ptr_addr;
  logic                        ptr_rvalid;
  logic       [    EOFS_W-1:0] ptr_rdata;
  logic                        ptr_ce;
  logic                        ptr_ue;
  owner_e                      ptr_owner;
  owner_e     [           1:0] ptr_owner_r;

  logic                        tab_gnt;
  logic       [    EDGE_W-1:0] tab_addr;
  logic       [           1:0] tab_read_r;
  logic                        col_ram_req;
  logic                        col_ram_we;
  logic       [EDGE_ABITS-1:0] col_ram_addr;
  logic                        col_rvalid;
  logic       [    EDGE_W-1:0] col_rdata;
  logic                        col_ce;
  logic                        col_ue;
  logic                        row_ram_req;
  logic                        row_ram_we;
  logic       [EDGE_ABITS-1:0] row_ram_addr;
  logic                        row_rvalid;
  logic       [    EDGE_W-1:0] row_rdata;
  logic                        row_ce;
  logic                        row_ue;

  logic                        col_bad_valid;
  logic       [    PROF_W-1:0] col_bad_slot;
  logic                        row_bad_valid;
  logic       [    PROF_W-1:0] row_bad_slot;
  logic                        tab_bad_valid;
  logic       [    PROF_W-1:0] tab_bad_slot;
  logic       [  PROFILES-1:0] slot_bad;
  logic       [  PROFILES-1:0] slot_bad_r;
  logic                        slot_start;
  logic                        slot_shape;
  logic                        slot_ready;
  logic       [    PROF_W-1:0] slot;
  // Validity follows the start and ready pulses, not the info valid bit
  /* verilator lint_off UNUSEDSIGNAL */
  prof_info_t                  slot_info;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Pointer RAM, lookups first
  // ==========================================================================

  assign col_ptr_gnt   = col_ptr_req;
  assign row_ptr_gnt   = row_ptr_req && !col_ptr_req;
  assign load_ptr_gnt  = load_ptr_req && !col_ptr_req && !row_ptr_req;
  assign scrub_ptr_gnt = scrub_ptr_req && !col_ptr_req && !row_ptr_req && !load_ptr_req;

  always_comb begin
    if (col_ptr_req) begin
      ptr_owner = OWN_COL;
    end else if (row_ptr_req) begin
      ptr_owner = OWN_ROW;
    end else if (load_ptr_req) begin
      ptr_owner = OWN_LOAD;
    end else if (scrub_ptr_req) begin
      ptr_owner = OWN_SCRUB;
    end else begin
      ptr_owner = OWN_NONE;
    end
  end

  assign ptr_req = ptr_owner != OWN_NONE;
  assign ptr_we = ((ptr_owner == OWN_LOAD) && load_ptr_we) || ((ptr_owner == OWN_SCRUB) && scrub_we);
  assign ptr_addr = PTR_ABITS'((ptr_owner == OWN_COL) ? col_ptr_addr :
                               (ptr_owner == OWN_ROW) ? row_ptr_addr :
                               (ptr_owner == OWN_LOAD) ? load_ptr_addr : PTR_W'(scrub_addr));

  // Writes return nothing, so they are not recorded as owners of a read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_owner_r <= {OWN_NONE, OWN_NONE};
    end else begin
      ptr_owner_r <= {ptr_owner_r[0], ptr_we ? OWN_NONE : ptr_owner};
    end
  end

  pen_ecc_sp #(
      .DEPTH(PTRS),
      .WIDTH(EOFS_W)
  ) u_ptr_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (ptr_req),
      .i_we    (ptr_we),
      .i_addr  (ptr_addr),
      .i_wdata ((ptr_owner == OWN_SCRUB) ? scrub_wdata : load_ptr_wdata),
      .o_rvalid(ptr_rvalid),
      .o_rdata (ptr_rdata),
      .o_ce    (ptr_ce),
      .o_ue    (ptr_ue)
  );

  // ==========================================================================
  // Edge RAMs, lookups first
  // ==========================================================================

  // The table port shares the lookups' priority over loader writes. It is
  // never active with the column lookup, which goes first.
  assign tab_gnt = i_tab_req_valid && !col_edge_req;
  assign tab_addr = o_prof[i_tab_req.slot].edge_base + i_tab_req.offset;
  assign load_col_gnt = load_col_req && !col_edge_req && !tab_gnt;
  assign load_row_gnt = load_row_req && !row_edge_req;
  assign scrub_col_gnt = scrub_col_req && !col_edge_req && !tab_gnt && !load_col_req;
  assign scrub_row_gnt = scrub_row_req && !row_edge_req && !load_row_req;

  assign col_ram_req = col_edge_req || tab_gnt || load_col_req || scrub_col_req;
  assign col_ram_we = !col_edge_req && !tab_gnt && (load_col_req || scrub_we);
  assign col_ram_addr = EDGE_ABITS'(col_edge_req ? col_edge_addr :
                                    tab_gnt      ? tab_addr :
                                    load_col_req ? load_edge_addr : scrub_addr);
  assign row_ram_req = row_edge_req || load_row_req || scrub_row_req;
  assign row_ram_we = !row_edge_req && (load_row_req || scrub_we);
  assign row_ram_addr = EDGE_ABITS'(row_edge_req ? row_edge_addr :
                                    load_row_req ? load_edge_addr : scrub_addr);

  // Scrub reads are marked so that their data never reaches a lookup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_col_rd_r <= '0;
      scrub_row_rd_r <= '0;
    end else begin
      scrub_col_rd_r <= {scrub_col_rd_r[0], scrub_col_gnt && !scrub_we};
      scrub_row_rd_r <= {scrub_row_rd_r[0], scrub_row_gnt && !scrub_we};
    end
  end

  pen_ecc_sp #(
      .DEPTH(EDGES),
      .WIDTH(EDGE_W)
  ) u_col_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (col_ram_req),
      .i_we    (col_ram_we),
      .i_addr  (col_ram_addr),
      .i_wdata (load_col_req ? load_edge_wdata : EDGE_W'(scrub_wdata)),
      .o_rvalid(col_rvalid),
      .o_rdata (col_rdata),
      .o_ce    (col_ce),
      .o_ue    (col_ue)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tab_read_r <= '0;
    end else begin
      tab_read_r <= {tab_read_r[0], tab_gnt};
    end
  end

  // Slot of each table read, for the invalidation
  logic [1:0][PROF_W-1:0] tab_slot_r;

  always_ff @(posedge i_clk) begin
    tab_slot_r <= {tab_slot_r[0], i_tab_req.slot};
  end

  assign o_tab_req_ready = !col_edge_req && i_rst_n;
  assign o_tab_rsp_valid = col_rvalid && tab_read_r[1];
  assign o_tab_rsp       = '{data: col_rdata, ecc_error: col_ue};
  assign tab_bad_valid   = o_tab_rsp_valid && col_ue;
  assign tab_bad_slot    = tab_slot_r[1];

  pen_ecc_sp #(
      .DEPTH(EDGES),
      .WIDTH(EDGE_W)
  ) u_row_ram (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (row_ram_req),
      .i_we    (row_ram_we),
      .i_addr  (row_ram_addr),
      .i_wdata (load_row_req ? load_edge_wdata : EDGE_W'(scrub_wdata)),
      .o_rvalid(row_rvalid),
      .o_rdata (row_rdata),
      .o_ce    (row_ce),
      .o_ue    (row_ue)
  );

  // ==========================================================================
  // Lookup ports
  // ==========================================================================

  pen_codemem_lookup #(
      .ROW_ORDER(1'b0)
  ) u_col_lookup (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_prof          (o_prof),
      .i_req_valid     (i_col_req_valid),
      .i_req           (i_col_req),
      .o_req_ready     (o_col_req_ready),
      .o_rsp_valid     (o_col_rsp_valid),
      .o_rsp           (o_col_rsp),
      .i_rsp_ready     (i_col_rsp_ready),
      .o_ptr_req       (col_ptr_req),
      .o_ptr_addr      (col_ptr_addr),
      .i_ptr_gnt       (col_ptr_gnt),
      .i_ptr_rvalid    (ptr_rvalid && (ptr_owner_r[1] == OWN_COL)),
      .i_ptr_rdata     (ptr_rdata),
      .i_ptr_ue        (ptr_ue),
      .o_edge_req      (col_edge_req),
      .o_edge_addr     (col_edge_addr),
      .i_edge_rvalid   (col_rvalid && !scrub_col_rd_r[1] && !tab_read_r[1]),
      .i_edge_rdata    (col_rdata),
      .i_edge_ue       (col_ue),
      .o_bad_slot_valid(col_bad_valid),
      .o_bad_slot      (col_bad_slot)
  );

  pen_codemem_lookup #(
      .ROW_ORDER(1'b1)
  ) u_row_lookup (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_prof          (o_prof),
      .i_req_valid     (i_row_req_valid),
      .i_req           (i_row_req),
      .o_req_ready     (o_row_req_ready),
      .o_rsp_valid     (o_row_rsp_valid),
      .o_rsp           (o_row_rsp),
      .i_rsp_ready     (i_row_rsp_ready),
      .o_ptr_req       (row_ptr_req),
      .o_ptr_addr      (row_ptr_addr),
      .i_ptr_gnt       (row_ptr_gnt),
      .i_ptr_rvalid    (ptr_rvalid && (ptr_owner_r[1] == OWN_ROW)),
      .i_ptr_rdata     (ptr_rdata),
      .i_ptr_ue        (ptr_ue),
      .o_edge_req      (row_edge_req),
      .o_edge_addr     (row_edge_addr),
      .i_edge_rvalid   (row_rvalid && !scrub_row_rd_r[1]),
      .i_edge_rdata    (row_rdata),
      .i_edge_ue       (row_ue),
      .o_bad_slot_valid(row_bad_valid),
      .o_bad_slot      (row_bad_slot)
  );

  // ==========================================================================
  // Loader
  // ==========================================================================

  pen_codemem_load #(
      .EDGES(EDGES),
      .PTRS (PTRS)
  ) u_load (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load_valid  (i_load_valid),
      .i_load        (i_load),
      .o_load_ready  (o_load_ready),
      .o_load_done   (o_load_done),
      .o_load_outcome(o_load_outcome),
      .i_abort       (i_load_abort),
      .i_slot_busy   (i_slot_busy),
      .i_prof        (o_prof),
      .o_slot_start  (slot_start),
      .o_slot_shape  (slot_shape),
      .o_slot_ready  (slot_ready),
      .o_slot        (slot),
      .o_slot_info   (slot_info),
      .o_rd_req_valid(o_rd_req_valid),
      .o_rd_req      (o_rd_req),
      .i_rd_req_ready(i_rd_req_ready),
      .i_rd_rsp_valid(i_rd_rsp_valid),
      .i_rd_rsp      (i_rd_rsp),
      .o_rd_rsp_ready(o_rd_rsp_ready),
      .o_ptr_req     (load_ptr_req),
      .o_ptr_we      (load_ptr_we),
      .o_ptr_addr    (load_ptr_addr),
      .o_ptr_wdata   (load_ptr_wdata),
      .i_ptr_gnt     (load_ptr_gnt),
      .i_ptr_rvalid  (ptr_rvalid && (ptr_owner_r[1] == OWN_LOAD)),
      .i_ptr_rdata   (ptr_rdata),
      .i_ptr_ue      (ptr_ue),
      .o_col_req     (load_col_req),
      .o_row_req     (load_row_req),
      .o_edge_addr   (load_edge_addr),
      .o_edge_wdata  (load_edge_wdata),
      .i_col_gnt     (load_col_gnt),
      .i_row_gnt     (load_row_gnt)
  );

  // ==========================================================================
  // Scrubber
  // ==========================================================================

  pen_scrub #(
      .INTERVAL_W(SCRUB_W)
  ) u_scrub (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_interval      (i_scrub_interval),
      .i_prof          (o_prof),
      .o_ptr_req       (scrub_ptr_req),
      .o_col_req       (scrub_col_req),
      .o_row_req       (scrub_row_req),
      .o_we            (scrub_we),
      .o_addr          (scrub_addr),
      .o_wdata         (scrub_wdata),
      .i_ptr_gnt       (scrub_ptr_gnt),
      .i_col_gnt       (scrub_col_gnt),
      .i_row_gnt       (scrub_row_gnt),
      .i_ptr_rvalid    (ptr_rvalid && (ptr_owner_r[1] == OWN_SCRUB)),
      .i_ptr_rdata     (ptr_rdata),
      .i_ptr_ce        (ptr_ce),
      .i_ptr_ue        (ptr_ue),
      .i_col_rvalid    (col_rvalid && scrub_col_rd_r[1]),
      .i_col_rdata     (col_rdata),
      .i_col_ce        (col_ce),
      .i_col_ue        (col_ue),
      .i_row_rvalid    (row_rvalid && scrub_row_rd_r[1]),
      .i_row_rdata     (row_rdata),
      .i_row_ce        (row_ce),
      .i_row_ue        (row_ue),
      .i_load_ptr_write(load_ptr_gnt && load_ptr_we),
      .i_load_ptr_addr (load_ptr_addr),
      .i_load_col_write(load_col_gnt),
      .i_load_row_write(load_row_gnt),
      .i_load_edge_addr(load_edge_addr),
      .o_lost_valid    (scrub_lost_valid),
      .o_lost_slot     (scrub_lost_slot)
  );

  always_comb begin
    o_slot_lost = '0;
    if (scrub_lost_valid) begin
      o_slot_lost[scrub_lost_slot] = 1'b1;
    end
  end

  // ==========================================================================
  // Profile slots
  // ==========================================================================

  // Uncorrectable words found by jobs
  always_comb begin
    slot_bad = '0;
    if (col_bad_valid) begin
      slot_bad[col_bad_slot] = 1'b1;
    end
    if (row_bad_valid) begin
      slot_bad[row_bad_slot] = 1'b1;
    end
    if (tab_bad_valid) begin
      slot_bad[tab_bad_slot] = 1'b1;
    end
  end

  // The slot is invalidated one cycle after the word leaves the decoder, to
  // keep the syndrome logic off the valid flops. The job that read the word
  // holds its slot for far longer, so no job can be dispatched to it meanwhile.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_bad_r <= '0;
    end else begin
      slot_bad_r <= slot_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 0; s < PROFILES; s++) begin
        o_prof[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < PROFILES; s++) begin
        if ((slot_start || slot_shape) && (slot == PROF_W'(s))) begin
          o_prof[s].valid <= 1'b0;
        end else if (slot_ready && (slot == PROF_W'(s))) begin
          o_prof[s].valid <= 1'b1;
        end
        if (slot_shape && (slot == PROF_W'(s))) begin
          o_prof[s].kind      <= slot_info.kind;
          o_prof[s].n         <= slot_info.n;
          o_prof[s].k         <= slot_info.k;
          o_prof[s].m         <= slot_info.m;
          o_prof[s].edges     <= slot_info.edges;
          o_prof[s].edge_base <= slot_info.edge_base;
          o_prof[s].ptr_base  <= slot_info.ptr_base;
        end
        if (slot_ready && (slot == PROF_W'(s))) begin
          o_prof[s].identity <= slot_info.identity;
        end
        if (slot_bad_r[s] || o_slot_lost[s]) begin
          o_prof[s].valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // SEC-DED events
  // ==========================================================================

  // Words read by the scrubber count as a source of their own
  logic scrub_ptr_rd;

  assign scrub_ptr_rd = (ptr_owner_r[1] == OWN_SCRUB);

  assign o_ecc_ce = ECC_CNT_W'(ptr_ce && !scrub_ptr_rd) + ECC_CNT_W'(col_ce && !scrub_col_rd_r[1])
                    + ECC_CNT_W'(row_ce && !scrub_row_rd_r[1]);
  assign o_ecc_ue = ECC_CNT_W'(ptr_ue && !scrub_ptr_rd) + ECC_CNT_W'(col_ue && !scrub_col_rd_r[1])
                    + ECC_CNT_W'(row_ue && !scrub_row_rd_r[1]);
  assign o_scrub_ce = ECC_CNT_W'(ptr_ce && scrub_ptr_rd) + ECC_CNT_W'(col_ce && scrub_col_rd_r[1])
                      + ECC_CNT_W'(row_ce && scrub_row_rd_r[1]);
  assign o_scrub_ue = ECC_CNT_W'(ptr_ue && scrub_ptr_rd) + ECC_CNT_W'(col_ue && scrub_col_rd_r[1])
                      + ECC_CNT_W'(row_ue && scrub_row_rd_r[1]);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_ptr_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {col_ptr_gnt, row_ptr_gnt, load_ptr_gnt}
  ));

  a_col_ram_lookup_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(col_edge_req && load_col_gnt));

  a_row_ram_lookup_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(row_edge_req && load_row_gnt));

  a_scrub_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(scrub_col_gnt && (col_edge_req || tab_gnt || load_col_req)) &&
      !(scrub_row_gnt && (row_edge_req || load_row_req)) &&
      !(scrub_ptr_gnt && (col_ptr_req || row_ptr_req || load_ptr_req)));

  a_tab_lookup_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_tab_req_valid && col_edge_req));

  a_tab_rsp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tab_gnt |=> ##1 o_tab_rsp_valid);

  a_tab_slot_carried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tab_gnt |=> ##1 (tab_bad_slot == $past(
      i_tab_req.slot, 2
  )));

  for (genvar s = 0; s < PROFILES; s++) begin : g_slot_assert
    a_bad_word_invalidates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_bad[s] |=> ##1 !o_prof[s].valid);

    a_valid_from_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_prof[s].valid && !(slot_ready && (slot == PROF_W'(s))) |=> !o_prof[s].valid);
  end

  a_load_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_done |-> !$isunknown(
      o_load_outcome
  ));

endmodule
