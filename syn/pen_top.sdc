# ============================================================================
# pen_top.sdc : timing constraints of the codec at 80 MHz
# ============================================================================

# ============================================================================
# Clock
# ============================================================================

set CLOCK_PORT        i_clk
set CLOCK_PERIOD      12.5
set CLOCK_UNCERTAINTY 0.30
set CLOCK_TRANSITION  0.20

create_clock -name core_clk -period $CLOCK_PERIOD [get_ports $CLOCK_PORT]
set_clock_uncertainty $CLOCK_UNCERTAINTY [get_clocks core_clk]
set_clock_transition  $CLOCK_TRANSITION  [get_clocks core_clk]

# ============================================================================
# Port budgets
# ============================================================================

# The APB and AXI peers launch and capture on i_clk, so each side of a port
# gets 30% of the period. Unit builds use the same budget on unit ports.
set INPUT_DELAY_MAX   [expr {0.30 * $CLOCK_PERIOD}]
set INPUT_DELAY_MIN   0.50
set OUTPUT_DELAY_MAX  [expr {0.30 * $CLOCK_PERIOD}]
set OUTPUT_DELAY_MIN  -0.20
set DRIVING_CELL      sg13g2_buf_4
set DRIVING_PIN       X
set OUTPUT_LOAD       0.010

set data_inputs [delete_from_list [all_inputs] [get_ports $CLOCK_PORT]]

set_input_delay  -max $INPUT_DELAY_MAX  -clock core_clk $data_inputs
set_input_delay  -min $INPUT_DELAY_MIN  -clock core_clk $data_inputs
set_output_delay -max $OUTPUT_DELAY_MAX -clock core_clk [all_outputs]
set_output_delay -min $OUTPUT_DELAY_MIN -clock core_clk [all_outputs]

set_driving_cell -lib_cell $DRIVING_CELL -pin $DRIVING_PIN $data_inputs
set_load $OUTPUT_LOAD [all_outputs]
