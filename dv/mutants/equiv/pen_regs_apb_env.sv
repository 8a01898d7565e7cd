// ============================================================================
// pen_regs_apb_env.sv : pen_regs with APB access phases after a setup
// ============================================================================

module pen_regs_apb_env
  import pen_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_psel,
    input  logic                                   i_penable,
    input  logic                                   i_pwrite,
    input  logic     [        11:0]                i_paddr,
    input  logic     [        31:0]                i_pwdata,
    input  logic     [         3:0]                i_pstrb,
    input  logic     [         2:0]                i_pprot,
    output logic     [        31:0]                o_prdata,
    output logic                                   o_pready,
    output logic                                   o_pslverr,
    output cfg_t                                   o_cfg,
    input  jq_stat_t                               i_jq_stat,
    input  jq_evt_t                                i_jq_evt,
    input  logic     [PROFILES-1:0]                i_prof_valid,
    input  logic     [ECC_SRCS-1:0][ECC_CNT_W-1:0] i_ecc_ce,
    input  logic     [ECC_SRCS-1:0][ECC_CNT_W-1:0] i_ecc_ue,
    input  logic     [         1:0]                i_bus_err_cnt,
    output logic     [        23:0]                o_scrub_interval,
    output logic                                   o_irq
);

  logic setup_prev_r;
  logic penable;

  // An access phase reaches the unit only in the cycle after a setup phase
  // out of reset, as it does when the master starts after reset and the unit
  // answers without wait states.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_prev_r <= 1'b0;
    end else begin
      setup_prev_r <= i_psel && !i_penable;
    end
  end

  assign penable = i_penable && setup_prev_r;

  pen_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_cfg           (o_cfg),
      .i_jq_stat       (i_jq_stat),
      .i_jq_evt        (i_jq_evt),
      .i_prof_valid    (i_prof_valid),
      .i_ecc_ce        (i_ecc_ce),
      .i_ecc_ue        (i_ecc_ue),
      .i_bus_err_cnt   (i_bus_err_cnt),
      .o_scrub_interval(o_scrub_interval),
      .o_irq           (o_irq)
  );

endmodule
