// ============================================================================
// pen_regs.sv : APB4 register file, interrupt and statistics
// ============================================================================

module pen_regs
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

  // ==========================================================================
  // Register map
  // ==========================================================================

  // verilog_format: off
  localparam logic [11:0] A_ID             = 12'h000;
  localparam logic [11:0] A_VERSION        = 12'h004;
  localparam logic [11:0] A_CTRL           = 12'h008;
  localparam logic [11:0] A_STATUS         = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS     = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE     = 12'h014;
  localparam logic [11:0] A_SQ_BASE_LO     = 12'h020;
  localparam logic [11:0] A_SQ_BASE_HI     = 12'h024;
  localparam logic [11:0] A_SQ_SIZE        = 12'h028;
  localparam logic [11:0] A_SQ_TAIL        = 12'h02C;
  localparam logic [11:0] A_SQ_HEAD        = 12'h030;
  localparam logic [11:0] A_CQ_BASE_LO     = 12'h040;
  localparam logic [11:0] A_CQ_BASE_HI     = 12'h044;
  localparam logic [11:0] A_CQ_SIZE        = 12'h048;
  localparam logic [11:0] A_CQ_HEAD        = 12'h04C;
  localparam logic [11:0] A_CQ_TAIL        = 12'h050;
  localparam logic [11:0] A_SCRUB_INTERVAL = 12'h060;
  localparam logic [11:0] A_JOB_STATUS     = 12'h070;
  localparam logic [11:0] A_STAT_BASE      = 12'h080;
  localparam logic [11:0] A_STAT_OUTCOME   = 12'h0A0;
  localparam logic [11:0] A_STAT_JOB_BASE  = 12'h0E0;
  localparam logic [11:0] A_STAT_ECC_BASE  = 12'h100;
  // verilog_format: on

  // verilog_format: off
  localparam logic [31:0] ID_VALUE      = 32'h5045_4E46;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0100;
  // verilog_format: on

  // verilog_format: off
  localparam int unsigned IRQ_BITS     = 4;
  localparam int unsigned IRQ_DONE     = 0;
  localparam int unsigned IRQ_RING_ERR = 1;
  localparam int unsigned IRQ_ECC_UE   = 2;
  localparam int unsigned IRQ_ECC_CE   = 3;
  // verilog_format: on

  // verilog_format: off
  localparam int unsigned OUTCOMES     = 13;
  localparam int unsigned STAT_W       = 32;
  localparam int unsigned STAT_INC_W   = 17;
  localparam int unsigned STAT_HIGH_W  = STAT_W - STAT_INC_W;
  localparam int unsigned SCRUB_W      = 24;
  localparam int unsigned ST_JOBS      = 0;
  localparam int unsigned ST_FAILED    = 1;
  localparam int unsigned ST_RECOVERED = 2;
  localparam int unsigned ST_UNRECOV   = 3;
  localparam int unsigned ST_CRC_FAIL  = 4;
  localparam int unsigned ST_BUS_ERR   = 5;
  localparam int unsigned ST_ECC_CE    = 6;
  localparam int unsigned ST_ECC_UE    = 7;
  localparam int unsigned ST_OUTCOME   = 8;
  localparam int unsigned ST_SOURCE    = ST_OUTCOME + OUTCOMES;
  localparam int unsigned ST_RESTORED  = ST_SOURCE + 1;
  localparam int unsigned ST_RETRIES   = ST_SOURCE + 2;
  localparam int unsigned ST_LOCATED   = ST_SOURCE + 3;
  localparam int unsigned ST_RESUME    = ST_SOURCE + 4;
  localparam int unsigned ST_KEPT      = ST_SOURCE + 5;
  localparam int unsigned ST_ECC_SRC   = ST_SOURCE + 6;
  localparam int unsigned STATS        = ST_ECC_SRC + 2 * ECC_SRCS;
  // verilog_format: on

  // Counter offsets: the first eight, one a record outcome, then source
  // segments, restored segments, retries, located segments, RESUME records
  // and kept images, then a corrected and an uncorrectable counter for each
  // SEC-DED source
  // called with constant arguments only, folded at elaboration
  // verilator coverage_off
  function automatic logic [11:0] stat_addr(input int unsigned stat);
    if (stat < ST_OUTCOME) begin
      return A_STAT_BASE + 12'(4 * stat);
    end else if (stat < ST_SOURCE) begin
      return A_STAT_OUTCOME + 12'(4 * (stat - ST_OUTCOME));
    end else if (stat < ST_ECC_SRC) begin
      return A_STAT_JOB_BASE + 12'(4 * (stat - ST_SOURCE));
    end
    return A_STAT_ECC_BASE + 12'(4 * (stat - ST_ECC_SRC));
  endfunction
  // verilator coverage_on

  // verilog_format: off
  localparam int unsigned RING_LOG2_W     = 4;
  localparam logic [3:0]  RING_LOG2_MIN   = 4'd4;
  localparam logic [3:0]  RING_LOG2_MAX   = 4'd12;
  localparam logic [3:0]  RING_LOG2_RESET = 4'd4;
  // verilog_format: on

  // Byte-strobed update of a register value
  function automatic logic [31:0] strobed(input logic [31:0] old_value,
                                          input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] value;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      value[byte_index*8+:8] = strobe[byte_index] ? new_value[byte_index*8+:8] :
          old_value[byte_index*8+:8];
    end
    return value;
  endfunction

  // The package names the offsets of the hybrid ARQ counters
  // verilog_format: off
  localparam logic [11:0] RESUME_ADDR = stat_addr(ST_RESUME);
  localparam logic [11:0] KEPT_ADDR   = stat_addr(ST_KEPT);
  // verilog_format: on

  if (RESUME_ADDR != STAT_RESUME_OFS || KEPT_ADDR != STAT_KEPT_OFS) begin : g_bad_map
    $error("STAT_RESUME or STAT_KEPT off its package offset");
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                               ready_r;
  logic                               enable_r;
  logic                               enable_nxt;
  logic [   IRQ_BITS-1:0]             irq_status_r;
  logic [   IRQ_BITS-1:0]             irq_status_nxt;
  logic [   IRQ_BITS-1:0]             irq_enable_r;
  logic [   IRQ_BITS-1:0]             irq_enable_nxt;
  logic [           31:4]             sq_base_lo_r;
  logic [           31:4]             sq_base_lo_nxt;
  logic [            7:0]             sq_base_hi_r;
  logic [            7:0]             sq_base_hi_nxt;
  logic [            3:0]             sq_log2_r;
  logic [            3:0]             sq_log2_nxt;
  logic [     RING_W-1:0]             sq_tail_r;
  logic [     RING_W-1:0]             sq_tail_nxt;
  logic                               sq_reset_r;
  logic [           31:4]             cq_base_lo_r;
  logic [           31:4]             cq_base_lo_nxt;
  logic [            7:0]             cq_base_hi_r;
  logic [            7:0]             cq_base_hi_nxt;
  logic [            3:0]             cq_log2_r;
  logic [            3:0]             cq_log2_nxt;
  logic [     RING_W-1:0]             cq_tail_r;
  logic [     RING_W-1:0]             cq_tail_nxt;
  logic                               cq_reset_r;
  logic [    SCRUB_W-1:0]             scrub_r;
  logic [    SCRUB_W-1:0]             scrub_nxt;
  logic [      STATS-1:0][STAT_W-1:0] stat_r;
  logic [      STATS-1:0][STAT_W-1:0] stat_nxt;
  logic                               irq_r;

  // ==========================================================================
  // Access decode
  // ==========================================================================

  logic                               access;
  logic                               wr_access;
  logic                               rd_access;
  logic                               mapped;
  logic                               read_only;
  logic                               ring_reg;
  logic                               size_reg;
  logic                               stat_reg;
  logic                               ring_locked;
  logic                               size_bad;
  logic                               setup;
  logic                               unmapped_r;
  logic                               fixed_error_r;
  logic                               ring_reg_r;
  logic                               size_reg_r;
  logic [RING_LOG2_W-1:0]             size_old_r;
  logic [RING_LOG2_W-1:0]             size_new;
  logic                               write_error;
  logic                               write_ok;
  logic [           31:0]             current;
  logic [           31:0]             merged;
  logic [           31:0]             read_data;
  logic [           31:0]             status_word;
  logic [           31:0]             cq_head_word;
  logic [           31:0]             job_status_word;
  logic [      STATS-1:0]             stat_hit;
  logic [      STATS-1:0]             stat_sel_r;
  logic [      STATS-1:0]             stat_clear;
  logic [      STATS-1:0]             stat_clear_r;
  logic [           31:0]             stat_word;

  assign access = i_psel && i_penable && ready_r && i_rst_n;
  assign wr_access = access && i_pwrite;
  assign rd_access = access && !i_pwrite;

  always_comb begin
    stat_word = '0;
    for (int stat = 0; stat < STATS; stat++) begin
      stat_hit[stat] = (i_paddr == stat_addr(stat));
      stat_word      = stat_word | (stat_hit[stat] ? stat_r[stat] : '0);
    end
  end

  assign stat_reg = |stat_hit;

  // The counter select is decoded from the address of the previous cycle,
  // which APB holds from the setup phase, so the clear does not pass through
  // the address compare and the write checks. A counter address never fails
  // a write, so wr_access alone qualifies the clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_sel_r <= '0;
    end else begin
      stat_sel_r <= stat_hit;
    end
  end

  assign stat_clear = wr_access ? stat_sel_r : '0;

  assign status_word = {
    20'd0,
    i_jq_stat.contexts,
    i_prof_valid,
    1'b0,
    i_jq_stat.ring_error,
    i_jq_stat.idle,
    i_jq_stat.busy
  };

  assign cq_head_word = {15'd0, i_jq_stat.cq_phase, 4'd0, i_jq_stat.cq_head};

  assign job_status_word = {
    i_jq_stat.job_valid, 7'd0, i_jq_stat.job_attempt, i_jq_stat.job_phase, i_jq_stat.job_seq
  };

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    current   = '0;
    unique case (i_paddr)
      A_ID: begin
        current   = ID_VALUE;
        read_only = 1'b1;
      end
      A_VERSION: begin
        current   = VERSION_VALUE;
        read_only = 1'b1;
      end
      A_CTRL:           current = {31'd0, enable_r};
      A_STATUS: begin
        current   = status_word;
        read_only = 1'b1;
      end
      A_IRQ_STATUS:     current = {28'd0, irq_status_r};
      A_IRQ_ENABLE:     current = {28'd0, irq_enable_r};
      A_SQ_BASE_LO:     current = {sq_base_lo_r, 4'd0};
      A_SQ_BASE_HI:     current = {24'd0, sq_base_hi_r};
      A_SQ_SIZE:        current = {28'd0, sq_log2_r};
      A_SQ_TAIL:        current = {20'd0, sq_tail_r};
      A_SQ_HEAD: begin
        current   = {20'd0, i_jq_stat.sq_head};
        read_only = 1'b1;
      end
      A_CQ_BASE_LO:     current = {cq_base_lo_r, 4'd0};
      A_CQ_BASE_HI:     current = {24'd0, cq_base_hi_r};
      A_CQ_SIZE:        current = {28'd0, cq_log2_r};
      A_CQ_HEAD: begin
        current   = cq_head_word;
        read_only = 1'b1;
      end
      A_CQ_TAIL:        current = {20'd0, cq_tail_r};
      A_SCRUB_INTERVAL: current = 32'(scrub_r);
      A_JOB_STATUS: begin
        current   = job_status_word;
        read_only = 1'b1;
      end
      default: begin
        mapped  = stat_reg;
        current = stat_word;
      end
    endcase
  end

  assign ring_reg = (i_paddr == A_SQ_BASE_LO) || (i_paddr == A_SQ_BASE_HI) ||
      (i_paddr == A_SQ_SIZE) || (i_paddr == A_CQ_BASE_LO) || (i_paddr == A_CQ_BASE_HI) ||
      (i_paddr == A_CQ_SIZE);
  assign size_reg = (i_paddr == A_SQ_SIZE) || (i_paddr == A_CQ_SIZE);
  assign ring_locked = enable_r || !i_jq_stat.idle;
  assign merged = strobed(current, i_pwdata, i_pstrb);

  // The address checks are decoded in the setup phase and registered, which
  // APB allows because the address holds into the access phase. This keeps
  // the address decode off the port-to-port path to o_pslverr. The ring lock
  // and the written size are still taken in the access phase.
  assign setup = i_psel && !i_penable;

  // An access phase with no setup phase since reset is refused with
  // PSLVERR, because its address checks were lost to the reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unmapped_r    <= 1'b1;
      fixed_error_r <= 1'b1;
      ring_reg_r    <= 1'b0;
      size_reg_r    <= 1'b0;
      size_old_r    <= '0;
    end else if (setup) begin
      unmapped_r    <= !mapped;
      fixed_error_r <= !mapped || read_only;
      ring_reg_r    <= ring_reg;
      size_reg_r    <= size_reg;
      size_old_r    <= current[RING_LOG2_W-1:0];
    end
  end

  assign size_new = i_pstrb[0] ? i_pwdata[RING_LOG2_W-1:0] : size_old_r;
  assign size_bad = (size_new < RING_LOG2_MIN) || (size_new > RING_LOG2_MAX);

  assign write_error = fixed_error_r || (ring_reg_r && ring_locked) || (size_reg_r && size_bad);
  assign write_ok = wr_access && !write_error;
  assign read_data = mapped ? current : '0;

  assign o_pready = ready_r && i_rst_n;
  assign o_pslverr = access && (i_pwrite ? write_error : unmapped_r);
  assign o_prdata = rd_access ? read_data : '0;

  // ==========================================================================
  // Control and ring registers
  // ==========================================================================

  logic sq_ring_write;
  logic cq_ring_write;

  assign sq_ring_write = write_ok &&
      ((i_paddr == A_SQ_BASE_LO) || (i_paddr == A_SQ_BASE_HI) || (i_paddr == A_SQ_SIZE));
  assign cq_ring_write = write_ok &&
      ((i_paddr == A_CQ_BASE_LO) || (i_paddr == A_CQ_BASE_HI) || (i_paddr == A_CQ_SIZE));

  always_comb begin
    enable_nxt     = enable_r;
    irq_enable_nxt = irq_enable_r;
    sq_base_lo_nxt = sq_base_lo_r;
    sq_base_hi_nxt = sq_base_hi_r;
    sq_log2_nxt    = sq_log2_r;
    sq_tail_nxt    = sq_tail_r;
    cq_base_lo_nxt = cq_base_lo_r;
    cq_base_hi_nxt = cq_base_hi_r;
    cq_log2_nxt    = cq_log2_r;
    cq_tail_nxt    = cq_tail_r;
    scrub_nxt      = scrub_r;

    if (write_ok) begin
      unique case (i_paddr)
        A_CTRL:           enable_nxt = merged[0];
        A_IRQ_ENABLE:     irq_enable_nxt = merged[IRQ_BITS-1:0];
        A_SQ_BASE_LO:     sq_base_lo_nxt = merged[31:4];
        A_SQ_BASE_HI:     sq_base_hi_nxt = merged[7:0];
        A_SQ_SIZE:        sq_log2_nxt = merged[3:0];
        A_SQ_TAIL:        sq_tail_nxt = merged[RING_W-1:0];
        A_CQ_BASE_LO:     cq_base_lo_nxt = merged[31:4];
        A_CQ_BASE_HI:     cq_base_hi_nxt = merged[7:0];
        A_CQ_SIZE:        cq_log2_nxt = merged[3:0];
        A_CQ_TAIL:        cq_tail_nxt = merged[RING_W-1:0];
        A_SCRUB_INTERVAL: scrub_nxt = merged[SCRUB_W-1:0];
        default:          ;
      endcase
    end

    if (sq_ring_write) begin
      sq_tail_nxt = '0;
    end
    if (cq_ring_write) begin
      cq_tail_nxt = '0;
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  logic                ecc_ce_any;
  logic                ecc_ue_any;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;

  assign ecc_ce_any = |i_ecc_ce;
  assign ecc_ue_any = |i_ecc_ue;

  always_comb begin
    irq_set               = '0;
    irq_set[IRQ_DONE]     = i_jq_evt.done && i_jq_evt.irq;
    irq_set[IRQ_RING_ERR] = i_jq_evt.ring_error;
    irq_set[IRQ_ECC_UE]   = ecc_ue_any;
    irq_set[IRQ_ECC_CE]   = ecc_ce_any;

    irq_clear             = '0;
    if (write_ok && (i_paddr == A_IRQ_STATUS)) begin
      irq_clear = i_pwdata[IRQ_BITS-1:0] & {IRQ_BITS{i_pstrb[0]}};
    end

    // A set in the same cycle as a clear wins
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================

  logic [    STATS-1:0][STAT_INC_W-1:0] stat_inc;
  logic [    STATS-1:0][STAT_INC_W-1:0] stat_inc_r;
  logic [ECC_CNT_W+2:0]                 ce_sum;
  logic [ECC_CNT_W+2:0]                 ue_sum;
  logic                                 evt_failed;
  logic [          7:0]                 evt_retries;

  always_comb begin
    ce_sum = '0;
    ue_sum = '0;
    for (int source = 0; source < ECC_SRCS; source++) begin
      ce_sum = ce_sum + (ECC_CNT_W + 3)'(i_ecc_ce[source]);
      ue_sum = ue_sum + (ECC_CNT_W + 3)'(i_ecc_ue[source]);
    end
  end

  assign evt_failed  = (i_jq_evt.outcome != OUT_COMPLETE) && (i_jq_evt.outcome != OUT_PARTIAL);
  assign evt_retries = (i_jq_evt.attempts > 8'd1) ? i_jq_evt.attempts - 8'd1 : 8'd0;

  always_comb begin
    stat_inc = '0;
    if (i_jq_evt.done) begin
      stat_inc[ST_JOBS]      = STAT_INC_W'(1);
      stat_inc[ST_FAILED]    = STAT_INC_W'(evt_failed);
      stat_inc[ST_RECOVERED] = STAT_INC_W'(i_jq_evt.recovered) + STAT_INC_W'(i_jq_evt.restored);
      stat_inc[ST_UNRECOV]   = STAT_INC_W'(i_jq_evt.unrecovered);
      stat_inc[ST_CRC_FAIL]  = STAT_INC_W'(i_jq_evt.crc_failures);
      stat_inc[ST_SOURCE]    = STAT_INC_W'(i_jq_evt.recovered);
      stat_inc[ST_RESTORED]  = STAT_INC_W'(i_jq_evt.restored);
      stat_inc[ST_RETRIES]   = STAT_INC_W'(evt_retries);
      stat_inc[ST_LOCATED]   = STAT_INC_W'(i_jq_evt.located);
      stat_inc[ST_RESUME]    = STAT_INC_W'(i_jq_evt.resume);
      stat_inc[ST_KEPT]      = STAT_INC_W'(i_jq_evt.kept);
      for (int code = 0; code < OUTCOMES; code++) begin
        if (i_jq_evt.outcome == outcome_e'(code)) begin
          stat_inc[ST_OUTCOME+code] = STAT_INC_W'(1);
        end
      end
    end
    stat_inc[ST_BUS_ERR] = STAT_INC_W'(i_bus_err_cnt);
    stat_inc[ST_ECC_CE]  = STAT_INC_W'(ce_sum);
    stat_inc[ST_ECC_UE]  = STAT_INC_W'(ue_sum);
    for (int source = 0; source < ECC_SRCS; source++) begin
      stat_inc[ST_ECC_SRC+2*source]   = STAT_INC_W'(i_ecc_ce[source]);
      stat_inc[ST_ECC_SRC+2*source+1] = STAT_INC_W'(i_ecc_ue[source]);
    end
  end

  // The increments are registered, so that the event decode and the
  // counter adders are timed apart. The clear is delayed with them, so that
  // a clearing write still drops the events of the cycles before it and keeps
  // those of its own cycle. The next APB access comes two cycles later at the
  // earliest and reads the cleared count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_inc_r   <= '0;
      stat_clear_r <= '0;
    end else begin
      stat_inc_r   <= stat_inc;
      stat_clear_r <= stat_clear;
    end
  end

  // The clear selects after the adder so that the APB strobes do not enter
  // its carry chain. The increment is added to the low bits alone, and its
  // carry selects the upper bits or their increment, so that the chain is as
  // long as the increment. The count saturates when that carry meets upper
  // bits that are all ones.
  always_comb begin
    for (int stat = 0; stat < STATS; stat++) begin
      logic [   STAT_INC_W:0] low_sum;
      logic [STAT_HIGH_W-1:0] high;
      logic [STAT_HIGH_W-1:0] high_next;
      logic                   carry;
      low_sum   = {1'b0, stat_r[stat][STAT_INC_W-1:0]} + {1'b0, stat_inc_r[stat]};
      high      = stat_r[stat][STAT_W-1:STAT_INC_W];
      high_next = high + 1'b1;
      carry     = low_sum[STAT_INC_W];
      if (stat_clear_r[stat]) begin
        stat_nxt[stat] = STAT_W'(stat_inc_r[stat]);
      end else if (carry && (&high)) begin
        stat_nxt[stat] = '1;
      end else begin
        stat_nxt[stat] = {carry ? high_next : high, low_sum[STAT_INC_W-1:0]};
      end
    end
  end

  // ==========================================================================
  // Flops
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= 1'b0;
      enable_r     <= 1'b0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      sq_base_lo_r <= '0;
      sq_base_hi_r <= '0;
      sq_log2_r    <= RING_LOG2_RESET;
      sq_tail_r    <= '0;
      sq_reset_r   <= 1'b0;
      cq_base_lo_r <= '0;
      cq_base_hi_r <= '0;
      cq_log2_r    <= RING_LOG2_RESET;
      cq_tail_r    <= '0;
      cq_reset_r   <= 1'b0;
      scrub_r      <= '0;
      stat_r       <= '0;
      irq_r        <= 1'b0;
    end else begin
      ready_r      <= 1'b1;
      enable_r     <= enable_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      sq_base_lo_r <= sq_base_lo_nxt;
      sq_base_hi_r <= sq_base_hi_nxt;
      sq_log2_r    <= sq_log2_nxt;
      sq_tail_r    <= sq_tail_nxt;
      sq_reset_r   <= sq_ring_write;
      cq_base_lo_r <= cq_base_lo_nxt;
      cq_base_hi_r <= cq_base_hi_nxt;
      cq_log2_r    <= cq_log2_nxt;
      cq_tail_r    <= cq_tail_nxt;
      cq_reset_r   <= cq_ring_write;
      scrub_r      <= scrub_nxt;
      stat_r       <= stat_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    o_cfg          = '0;
    o_cfg.enable   = enable_r;
    o_cfg.sq_base  = {sq_base_hi_r, sq_base_lo_r, 4'd0};
    o_cfg.sq_log2  = sq_log2_r;
    o_cfg.sq_tail  = sq_tail_r;
    o_cfg.sq_reset = sq_reset_r;
    o_cfg.cq_base  = {cq_base_hi_r, cq_base_lo_r, 4'd0};
    o_cfg.cq_log2  = cq_log2_r;
    o_cfg.cq_tail  = cq_tail_r;
    o_cfg.cq_reset = cq_reset_r;
  end

  assign o_scrub_interval = scrub_r;
  assign o_irq            = irq_r && i_rst_n;

  // APB protection and the record's bus error flag carry no information here.
  // AXI error responses are counted from i_bus_err_cnt instead.
  logic unused;
  assign unused = ^{i_pprot, i_jq_evt.bus_error};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // assertions and their helpers, never synthesized
  // verilator coverage_off
  // no transfer completes in reset
  a_pready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_irq_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_irq);

  a_pslverr_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> i_psel && i_penable);

  a_stat_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(stat_hit));

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));

  a_ring_sizes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sq_log2_r >= RING_LOG2_MIN) && (sq_log2_r <= RING_LOG2_MAX) &&
    (cq_log2_r >= RING_LOG2_MIN) && (cq_log2_r <= RING_LOG2_MAX));

  a_ring_write_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sq_ring_write || cq_ring_write) |-> !enable_r && i_jq_stat.idle);

  a_sq_reset_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sq_reset_r |=> !sq_reset_r);

  a_cq_reset_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cq_reset_r |=> !cq_reset_r);

  a_irq_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |irq_set |=> (irq_status_r & $past(
      irq_set
  )) == $past(
      irq_set
  ));

  function automatic logic [STAT_W-1:0] sat_sum(input logic [STAT_W-1:0] count,
                                                input logic [STAT_INC_W-1:0] increment);
    logic [STAT_W:0] sum;
    sum = {1'b0, count} + (STAT_W + 1)'(increment);
    return sum[STAT_W] ? '1 : sum[STAT_W-1:0];
  endfunction

  for (genvar stat = 0; stat < STATS; stat++) begin : g_stat_assert
    a_stat_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&stat_r[stat]) && !stat_clear_r[stat] |=> &stat_r[stat]);

    // the split adder against one wide saturating sum
    a_stat_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stat_clear_r[stat] |-> stat_nxt[stat] == sat_sum(
        stat_r[stat], stat_inc_r[stat]
    ));
  end

  // setup phase seen since reset
  logic setup_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_seen_r <= 1'b0;
    end else if (setup) begin
      setup_seen_r <= 1'b1;
    end
  end

  a_held_access_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access && !setup_seen_r |-> o_pslverr && !write_ok);

  // registered counter select
  a_stat_sel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && setup_seen_r |-> stat_sel_r == stat_hit);

  // registered address checks
  a_checks_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access && setup_seen_r |->
    (unmapped_r == !mapped) && (fixed_error_r == (!mapped || read_only)) &&
    (ring_reg_r == ring_reg) && (size_reg_r == size_reg) &&
    (!size_reg_r || (size_new == merged[RING_LOG2_W-1:0])));

  // every record counts under exactly one outcome
  logic [OUTCOMES-1:0] outcome_counted;

  always_comb begin
    for (int code = 0; code < OUTCOMES; code++) begin
      outcome_counted[code] = stat_inc[ST_OUTCOME+code] != '0;
    end
  end

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_jq_evt.done |-> $onehot(
      outcome_counted
  ));

  a_stat_write_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_access && stat_reg && setup_seen_r |-> write_ok);

  // APB requester keeps the transfer stable through its access phase
  a_apb_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));
  // verilator coverage_on
`endif

endmodule
