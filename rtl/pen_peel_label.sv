// ============================================================================
// pen_peel_label.sv : check label pipeline of location
// ============================================================================

module pen_peel_label
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // The flush drops the labels on their way. The locate flag marks a
    // label of the location phase.
    input logic             i_flush,
    input logic             i_valid,
    input logic [IDX_W-1:0] i_check,
    input logic             i_locate,

    output logic               o_valid,
    output logic [  IDX_W-1:0] o_check,
    output logic               o_locate,
    output logic [LABEL_W-1:0] o_label
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned MULTS = 2;

  // ==========================================================================
  // Constant functions of the multiplier trees
  // ==========================================================================

  function automatic int unsigned set_bits(input logic [LABEL_W-1:0] value);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < LABEL_W; i++) begin
      count += int'(value[i]);
    end
    return count;
  endfunction

  // Position of set bit number row, counting from bit 0
  function automatic int unsigned set_bit_at(input logic [LABEL_W-1:0] value,
                                             input int unsigned row);
    int unsigned seen;
    int unsigned position;
    seen = 0;
    position = 0;
    for (int unsigned i = 0; i < LABEL_W; i++) begin
      if (value[i]) begin
        if (seen == row) begin
          position = i;
        end
        seen++;
      end
    end
    return position;
  endfunction

  // Rows left after some levels of 3:2 compressors
  function automatic int unsigned rows_left(input int unsigned rows, input int unsigned levels);
    int unsigned count;
    count = rows;
    for (int unsigned l = 0; l < levels; l++) begin
      count = count / 3 * 2 + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned tree_levels(input int unsigned rows);
    int unsigned levels;
    levels = 0;
    for (int unsigned l = 0; l < LABEL_W; l++) begin
      if (rows_left(rows, l) > 2) begin
        levels = l + 1;
      end
    end
    return levels;
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic [ STAGES-1:0]              valid_r;
  logic [ STAGES-1:0][  IDX_W-1:0] check_r;
  logic [ STAGES-1:0]              locate_r;

  logic [LABEL_W-1:0]              seed_mix;
  logic [  MULTS-1:0][LABEL_W-1:0] operand;
  logic [  MULTS-1:0][LABEL_W-1:0] sum_r;
  logic [  MULTS-1:0][LABEL_W-1:0] carry_r;
  logic [LABEL_W-1:0]              product_a;
  logic [LABEL_W-1:0]              mix_r;
  logic [LABEL_W-1:0]              product_b;
  logic [LABEL_W-1:0]              label_r;

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    check_r  <= {check_r[STAGES-2:0], i_check};
    locate_r <= {locate_r[STAGES-2:0], i_locate};
  end

  // ==========================================================================
  // Multiplies
  // ==========================================================================

  // The check is registered first, because it arrives late from the ECC
  // decode of the record. Each 32-bit constant multiply then takes two
  // stages. The first reduces the shifted copies of x to a sum and a carry
  // word by 3:2 compressors, with no carry chain, and the second adds the
  // two words. Synthesis therefore cannot trade a fast multiply for a small
  // one, and each stage holds at most one 32-bit carry chain.
  always_comb begin
    seed_mix = LABEL_SEED | LABEL_W'(check_r[0]);
    seed_mix = seed_mix ^ (seed_mix >> 16);
  end

  assign operand[0] = seed_mix;
  assign operand[1] = mix_r;

  for (genvar k = 0; k < MULTS; k++) begin : g_mult
    localparam logic [LABEL_W-1:0] MULT = (k == 0) ? LABEL_MULT_A : LABEL_MULT_B;
    localparam int unsigned ROWS = set_bits(MULT);
    localparam int unsigned LEVELS = tree_levels(ROWS);

    // Rows past those left at a level are tied to zero and never read
    // verilator lint_off UNUSEDSIGNAL
    logic [LEVELS:0][ROWS-1:0][LABEL_W-1:0] tree;
    // verilator lint_on UNUSEDSIGNAL

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign tree[0][r] = operand[k] << set_bit_at(MULT, r);
    end

    for (genvar l = 0; l < LEVELS; l++) begin : g_level
      localparam int unsigned IN = rows_left(ROWS, l);
      localparam int unsigned OUT = rows_left(ROWS, l + 1);
      localparam int unsigned GROUPS = IN / 3;

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        assign tree[l+1][2*g] = tree[l][3*g] ^ tree[l][3*g+1] ^ tree[l][3*g+2];
        assign tree[l+1][2*g+1] = ((tree[l][3*g] & tree[l][3*g+1])
                                   | (tree[l][3*g] & tree[l][3*g+2])
                                   | (tree[l][3*g+1] & tree[l][3*g+2])) << 1;
      end

      for (genvar p = 3 * GROUPS; p < IN; p++) begin : g_pass
        assign tree[l+1][p-GROUPS] = tree[l][p];
      end

      for (genvar z = OUT; z < ROWS; z++) begin : g_zero
        assign tree[l+1][z] = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      sum_r[k]   <= tree[LEVELS][0];
      carry_r[k] <= tree[LEVELS][1];
    end
  end

  // stage 3: first sum, then the second shift mix
  assign product_a = sum_r[0] + carry_r[0];

  always_ff @(posedge i_clk) begin
    mix_r <= product_a ^ (product_a >> 15);
  end

  // stage 5: second sum, then the final shift mix
  assign product_b = sum_r[1] + carry_r[1];

  always_ff @(posedge i_clk) begin
    label_r <= product_b ^ (product_b >> 16);
  end

  assign o_valid  = valid_r[STAGES-1];
  assign o_check  = check_r[STAGES-1];
  assign o_locate = locate_r[STAGES-1];
  assign o_label  = label_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Only failing checks of an earlier data phase are ever flushed
  a_flush_data_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush |-> (valid_r & locate_r) == '0 && !(i_valid && i_locate));

  a_known_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_check));

  // The split multiplies against the unsplit steps of the package
  a_label_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_label == label_step_c(
      label_step_b(label_step_a(o_check))
  ));

  // Example labels of the specification
  a_example_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_check == '0 |-> o_label == 32'h08C6_35AD);

  a_example_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_check == IDX_W'(1) |-> o_label == 32'hF2A5_0E6A);

endmodule
