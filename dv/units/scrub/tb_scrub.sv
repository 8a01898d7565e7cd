// ============================================================================
// tb_scrub.sv : pen_scrub wrapper with a slot table written by the harness
// ============================================================================

module tb_scrub
  import pen_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic [      23:0] i_interval,

  // slot table
  input  logic              i_slot_we,
  input  logic [PROF_W-1:0] i_slot,
  input  logic              i_slot_valid,
  input  logic              i_slot_binary,
  input  logic [ CNT_W-1:0] i_slot_n,
  input  logic [ CNT_W-1:0] i_slot_m,
  input  logic [EOFS_W-1:0] i_slot_edges,
  input  logic [EDGE_W-1:0] i_slot_edge_base,
  input  logic [ PTR_W-1:0] i_slot_ptr_base,

  output logic              o_ptr_req,
  output logic              o_col_req,
  output logic              o_row_req,
  output logic              o_we,
  output logic [EDGE_W-1:0] o_addr,
  output logic [EOFS_W-1:0] o_wdata,
  input  logic              i_ptr_gnt,
  input  logic              i_col_gnt,
  input  logic              i_row_gnt,
  input  logic              i_ptr_rvalid,
  input  logic [EOFS_W-1:0] i_ptr_rdata,
  input  logic              i_ptr_ce,
  input  logic              i_ptr_ue,
  input  logic              i_col_rvalid,
  input  logic [EDGE_W-1:0] i_col_rdata,
  input  logic              i_col_ce,
  input  logic              i_col_ue,
  input  logic              i_row_rvalid,
  input  logic [EDGE_W-1:0] i_row_rdata,
  input  logic              i_row_ce,
  input  logic              i_row_ue,
  input  logic              i_load_ptr_write,
  input  logic [ PTR_W-1:0] i_load_ptr_addr,
  input  logic              i_load_col_write,
  input  logic              i_load_row_write,
  input  logic [EDGE_W-1:0] i_load_edge_addr,
  output logic              o_lost_valid,
  output logic [PROF_W-1:0] o_lost_slot
);

  prof_info_t [PROFILES-1:0] prof_r;

  // The harness writes a slot between edges, so the change is seen from the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prof_r <= '0;
    end else if (i_slot_we) begin
      prof_r[i_slot].valid     <= i_slot_valid;
      prof_r[i_slot].kind      <= i_slot_binary ? KIND_BINARY : KIND_RS;
      prof_r[i_slot].n         <= i_slot_n;
      prof_r[i_slot].k         <= '0;
      prof_r[i_slot].m         <= i_slot_m;
      prof_r[i_slot].edges     <= i_slot_edges;
      prof_r[i_slot].edge_base <= i_slot_edge_base;
      prof_r[i_slot].ptr_base  <= i_slot_ptr_base;
    end
  end

  pen_scrub #(
    .INTERVAL_W(24)
  ) u_scrub (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_interval      (i_interval),
    .i_prof          (prof_r),
    .o_ptr_req       (o_ptr_req),
    .o_col_req       (o_col_req),
    .o_row_req       (o_row_req),
    .o_we            (o_we),
    .o_addr          (o_addr),
    .o_wdata         (o_wdata),
    .i_ptr_gnt       (i_ptr_gnt),
    .i_col_gnt       (i_col_gnt),
    .i_row_gnt       (i_row_gnt),
    .i_ptr_rvalid    (i_ptr_rvalid),
    .i_ptr_rdata     (i_ptr_rdata),
    .i_ptr_ce        (i_ptr_ce),
    .i_ptr_ue        (i_ptr_ue),
    .i_col_rvalid    (i_col_rvalid),
    .i_col_rdata     (i_col_rdata),
    .i_col_ce        (i_col_ce),
    .i_col_ue        (i_col_ue),
    .i_row_rvalid    (i_row_rvalid),
    .i_row_rdata     (i_row_rdata),
    .i_row_ce        (i_row_ce),
    .i_row_ue        (i_row_ue),
    .i_load_ptr_write(i_load_ptr_write),
    .i_load_ptr_addr (i_load_ptr_addr),
    .i_load_col_write(i_load_col_write),
    .i_load_row_write(i_load_row_write),
    .i_load_edge_addr(i_load_edge_addr),
    .o_lost_valid    (o_lost_valid),
    .o_lost_slot     (o_lost_slot)
  );

endmodule
