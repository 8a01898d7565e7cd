// ============================================================================
// pen_peel_label.sv : check label pipeline of location
// ============================================================================

module pen_peel_label
  import pen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // the locate flag marks a label of the location phase
    input logic             i_valid,
    input logic [IDX_W-1:0] i_check,
    input logic             i_locate,

    output logic               o_valid,
    output logic [  IDX_W-1:0] o_check,
    output logic               o_locate,
    output logic [LABEL_W-1:0] o_label
);

  localparam int unsigned STAGES = 3;

  // ==========================================================================
  // Stages
  // ==========================================================================

  // One multiply a stage, so that each 32-bit product has a cycle of its own
  logic [STAGES-1:0]              valid_r;
  logic [STAGES-1:0][  IDX_W-1:0] check_r;
  logic [STAGES-1:0]              locate_r;
  logic [STAGES-1:0][LABEL_W-1:0] value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    check_r    <= {check_r[STAGES-2:0], i_check};
    locate_r   <= {locate_r[STAGES-2:0], i_locate};
    value_r[0] <= label_step_a(i_check);
    value_r[1] <= label_step_b(value_r[0]);
    value_r[2] <= label_step_c(value_r[1]);
  end

  assign o_valid  = valid_r[STAGES-1];
  assign o_check  = check_r[STAGES-1];
  assign o_locate = locate_r[STAGES-1];
  assign o_label  = value_r[STAGES-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_known_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_check));

  // Example labels of the specification
  a_example_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_check == '0 |-> o_label == 32'h08C6_35AD);

  a_example_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_check == IDX_W'(1) |-> o_label == 32'hF2A5_0E6A);

endmodule
