// ============================================================================
// tb_regs.sv : pen_regs wrapper with scalar event ports
// ============================================================================

module tb_regs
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
  output logic     [        31:0]                o_prdata,
  output logic                                   o_pready,
  output logic                                   o_pslverr,
  input  logic                                   i_done,
  input  logic                                   i_done_irq,
  input  logic     [         7:0]                i_outcome,
  input  logic     [        15:0]                i_recovered,
  input  logic     [        15:0]                i_restored,
  input  logic     [        15:0]                i_unrecovered,
  input  logic     [        15:0]                i_crc_failures,
  input  logic     [         7:0]                i_attempts,
  input  logic     [         7:0]                i_located,
  input  logic                                   i_resume,
  input  logic                                   i_kept,
  input  logic     [ECC_SRCS-1:0][ECC_CNT_W-1:0] i_ecc_ce,
  input  logic     [ECC_SRCS-1:0][ECC_CNT_W-1:0] i_ecc_ue,
  input  logic     [         1:0]                i_bus_err_cnt,
  output logic                                   o_irq
);

  jq_stat_t stat;
  jq_evt_t  evt;
  cfg_t     cfg;
  logic     [23:0] scrub_interval;

  // Idle engine
  always_comb begin
    stat      = '0;
    stat.idle = 1'b1;
  end

  always_comb begin
    evt              = '0;
    evt.done         = i_done;
    evt.irq          = i_done_irq;
    evt.outcome      = outcome_e'(i_outcome);
    evt.recovered    = i_recovered;
    evt.restored     = i_restored;
    evt.unrecovered  = i_unrecovered;
    evt.crc_failures = i_crc_failures;
    evt.attempts     = i_attempts;
    evt.located      = i_located;
    evt.resume       = i_resume;
    evt.kept         = i_kept;
  end

  pen_regs u_regs (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_psel          (i_psel),
    .i_penable       (i_penable),
    .i_pwrite        (i_pwrite),
    .i_paddr         (i_paddr),
    .i_pwdata        (i_pwdata),
    .i_pstrb         (i_pstrb),
    .i_pprot         (3'd0),
    .o_prdata        (o_prdata),
    .o_pready        (o_pready),
    .o_pslverr       (o_pslverr),
    .o_cfg           (cfg),
    .i_jq_stat       (stat),
    .i_jq_evt        (evt),
    .i_prof_valid    ('0),
    .i_ecc_ce        (i_ecc_ce),
    .i_ecc_ue        (i_ecc_ue),
    .i_bus_err_cnt   (i_bus_err_cnt),
    .o_scrub_interval(scrub_interval),
    .o_irq           (o_irq)
  );

  logic unused;
  assign unused = ^{cfg, scrub_interval};

endmodule
