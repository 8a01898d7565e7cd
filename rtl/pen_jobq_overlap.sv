// ============================================================================
// pen_jobq_overlap.sv : area overlap checks at dispatch
// ============================================================================

module pen_jobq_overlap
  import pen_pkg::*;
  import pen_jobq_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    input  logic       i_restart,
    input  desc_t      i_desc,
    input  prof_info_t i_prof,
    output logic       o_done,
    output logic       o_bad
);

  // verilog_format: off
  localparam int unsigned END_W     = ADDR_W + 1;             // sums do not wrap at 2**40
  localparam int unsigned FACTOR_W  = 16;                     // n or scratch slots
  localparam int unsigned FHALF_W   = FACTOR_W / 2;
  localparam int unsigned SHALF_W   = STRIDE_W / 2;
  localparam int unsigned PART_W    = FHALF_W + SHALF_W;
  localparam int unsigned PARTS     = 4;
  localparam int unsigned AREAS     = 6;
  localparam int unsigned PAIRS     = 11;
  localparam int unsigned STAGES    = 4;
  localparam int unsigned AGE_W     = $clog2(STAGES + 1);
  localparam int unsigned BITMAP_W  = CNT_W + 5;              // 16 ceil(n / 128) bytes
  // verilog_format: on

  // Areas
  localparam int unsigned A_BLOCK = 0;
  localparam int unsigned A_ERASURE = 1;
  localparam int unsigned A_UNREC = 2;
  localparam int unsigned A_SCRATCH = 3;
  localparam int unsigned A_STATE_IN = 4;
  localparam int unsigned A_STATE_OUT = 5;

  // Pairs checked, and which of them a job uses
  localparam int unsigned PAIR_A[PAIRS] = '{
      A_SCRATCH,
      A_SCRATCH,
      A_SCRATCH,
      A_STATE_IN,
      A_STATE_IN,
      A_STATE_IN,
      A_STATE_OUT,
      A_STATE_OUT,
      A_STATE_OUT,
      A_STATE_OUT,
      A_STATE_OUT
  };
  localparam int unsigned PAIR_B[PAIRS] = '{
      A_BLOCK,
      A_ERASURE,
      A_UNREC,
      A_BLOCK,
      A_UNREC,
      A_SCRATCH,
      A_BLOCK,
      A_ERASURE,
      A_UNREC,
      A_SCRATCH,
      A_STATE_IN
  };
  localparam bit PAIR_IN[PAIRS] = '{0, 0, 0, 1, 1, 1, 0, 0, 0, 0, 1};
  localparam bit PAIR_OUT[PAIRS] = '{0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1};

  // ==========================================================================
  // Age of the checked job
  // ==========================================================================

  // The stages run freely on the descriptor at the head of dispatch, which
  // stays unchanged while i_valid holds. The result stands once that job has
  // been there for every stage.
  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] age_nxt;

  always_comb begin
    age_nxt = age_r;
    if (!i_valid || i_restart) begin
      age_nxt = '0;
    end else if (age_r != AGE_W'(STAGES)) begin
      age_nxt = age_r + 1'b1;
    end
  end

  // ==========================================================================
  // Stage 1: partial products and bitmap lengths
  // ==========================================================================

  logic [   PARTS-1:0][PART_W-1:0] block_part_r;
  logic [   PARTS-1:0][PART_W-1:0] scratch_part_r;
  logic [BITMAP_W-1:0]             erasure_len_r;
  logic [BITMAP_W-1:0]             unrec_len_r;

  function automatic logic [PARTS-1:0][PART_W-1:0] partial_products(
      input logic [FACTOR_W-1:0] factor, input logic [STRIDE_W-1:0] stride);
    logic [PARTS-1:0][PART_W-1:0] prod;
    prod[0] = PART_W'(factor[FHALF_W-1:0]) * PART_W'(stride[SHALF_W-1:0]);
    prod[1] = PART_W'(factor[FHALF_W-1:0]) * PART_W'(stride[STRIDE_W-1:SHALF_W]);
    prod[2] = PART_W'(factor[FACTOR_W-1:FHALF_W]) * PART_W'(stride[SHALF_W-1:0]);
    prod[3] = PART_W'(factor[FACTOR_W-1:FHALF_W]) * PART_W'(stride[STRIDE_W-1:SHALF_W]);
    return prod;
  endfunction

  // Bytes of a bitmap of bits entries, whole beats
  function automatic logic [BITMAP_W-1:0] bitmap_bytes(input logic [CNT_W-1:0] bits);
    return ((BITMAP_W'(bits) + BITMAP_W'(DATA_W - 1)) >> $clog2(DATA_W)) << $clog2(STRB_W);
  endfunction

  always_ff @(posedge i_clk) begin
    block_part_r   <= partial_products(FACTOR_W'(i_prof.n), i_desc.stride);
    scratch_part_r <= partial_products(i_desc.scratch_slots, i_desc.stride);
    erasure_len_r  <= bitmap_bytes(i_prof.n);
    unrec_len_r    <= bitmap_bytes(i_prof.k);
  end

  // ==========================================================================
  // Stage 2: area ends
  // ==========================================================================

  typedef logic [1:0][END_W-1:0] save_row_t;

  // Carry-save row, three terms to a sum (word 1) and a carry (word 0)
  function automatic save_row_t carry_save(input logic [END_W-1:0] a, input logic [END_W-1:0] b,
                                           input logic [END_W-1:0] c);
    save_row_t row;
    row[1] = a ^ b ^ c;
    row[0] = ((a & b) | (a & c) | (b & c)) << 1;
    return row;
  endfunction

  // Base plus a product in four parts, by carry-save rows and one adder
  function automatic logic [END_W-1:0] area_end(input logic [ADDR_W-1:0] base,
                                                input logic [PARTS-1:0][PART_W-1:0] prod);
    save_row_t row_a;
    save_row_t row_b;
    save_row_t row_c;
    row_a = carry_save(END_W'(base), END_W'(prod[0]), END_W'(prod[1]) << SHALF_W);
    row_b = carry_save(row_a[1], row_a[0], END_W'(prod[2]) << FHALF_W);
    row_c = carry_save(row_b[1], row_b[0], END_W'(prod[3]) << (FHALF_W + SHALF_W));
    return row_c[1] + row_c[0];
  endfunction

  logic [AREAS-1:0][ADDR_W-1:0] area_start;
  logic [AREAS-1:0][ END_W-1:0] area_end_r;

  assign area_start[A_BLOCK]     = i_desc.block_base;
  assign area_start[A_ERASURE]   = i_desc.erasure_addr;
  assign area_start[A_UNREC]     = i_desc.unrec_addr;
  assign area_start[A_SCRATCH]   = i_desc.scratch_base;
  assign area_start[A_STATE_IN]  = i_desc.state_in;
  assign area_start[A_STATE_OUT] = i_desc.state_out;

  always_ff @(posedge i_clk) begin
    area_end_r[A_BLOCK]     <= area_end(i_desc.block_base, block_part_r);
    area_end_r[A_ERASURE]   <= END_W'(i_desc.erasure_addr) + END_W'(erasure_len_r);
    area_end_r[A_UNREC]     <= END_W'(i_desc.unrec_addr) + END_W'(unrec_len_r);
    area_end_r[A_SCRATCH]   <= area_end(i_desc.scratch_base, scratch_part_r);
    area_end_r[A_STATE_IN]  <= END_W'(i_desc.state_in) + END_W'(STATE_AREA_BYTES);
    area_end_r[A_STATE_OUT] <= END_W'(i_desc.state_out) + END_W'(STATE_AREA_BYTES);
  end

  // ==========================================================================
  // Stage 3: range compares
  // ==========================================================================

  logic [PAIRS-1:0] a_below_b_r;
  logic [PAIRS-1:0] b_below_a_r;

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      a_below_b_r[pair] <= END_W'(area_start[PAIR_A[pair]]) < area_end_r[PAIR_B[pair]];
      b_below_a_r[pair] <= END_W'(area_start[PAIR_B[pair]]) < area_end_r[PAIR_A[pair]];
    end
  end

  // ==========================================================================
  // Stage 4: pairs of the job combined
  // ==========================================================================

  logic             resume;
  logic             keep;
  logic [PAIRS-1:0] used;
  logic             bad_r;

  assign resume = (i_desc.opcode == OPC_RESUME);
  assign keep   = i_desc.flags.keep;

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      used[pair] = (!PAIR_IN[pair] || resume) && (!PAIR_OUT[pair] || keep);
    end
  end

  always_ff @(posedge i_clk) begin
    bad_r <= |(used & a_below_b_r & b_below_a_r);
  end

  // ==========================================================================
  // Flops
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else begin
      age_r <= age_nxt;
    end
  end

  assign o_done = (age_r == AGE_W'(STAGES));
  assign o_bad  = bad_r;

  // Descriptor fields of other jobs and profile fields the areas do not use
  logic unused;
  assign unused = ^{i_desc.tag, i_desc.profile, i_desc.flags.trailers, i_desc.flags.irq,
                    i_desc.flags.restore_parity, i_desc.flags.check, i_desc.retry_limit,
                    i_desc.seg_size, i_desc.edge_base, i_desc.ptr_base, i_desc.target,
                    i_prof.valid, i_prof.kind, i_prof.m, i_prof.edges, i_prof.edge_base,
                    i_prof.ptr_base, i_prof.identity};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // assertions and their helpers, never synthesized
  // verilator coverage_off
  logic [END_W-1:0] block_end_ref;
  logic [END_W-1:0] scratch_end_ref;

  assign block_end_ref = END_W'(i_desc.block_base) + END_W'(i_prof.n) * END_W'(i_desc.stride);
  assign scratch_end_ref = END_W'(i_desc.scratch_base) +
      END_W'(i_desc.scratch_slots) * END_W'(i_desc.stride);

  // The split products and registered compares against whole sums
  a_block_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    age_r >= AGE_W'(2) |-> area_end_r[A_BLOCK] == block_end_ref);

  a_scratch_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    age_r >= AGE_W'(2) |-> area_end_r[A_SCRATCH] == scratch_end_ref);

  a_age_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_restart |=> (age_r == $past(
      age_r
  ) + 1'b1) || (age_r == AGE_W'(STAGES)));

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_restart |=> !i_valid || $stable(
      i_desc
  ) && $stable(
      i_prof.n
  ) && $stable(
      i_prof.k
  ));
  // verilator coverage_on
`endif

endmodule
