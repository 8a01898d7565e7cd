# ============================================================================
# pen_top_target.sdc : tighter synthesis target for the layout netlist
# ============================================================================

# Read by synthesis after pen_top.sdc, and never by the layout flow. The
# netlist handed to layout is timed as written (ideal clock, wire loads by
# fan-out, cells as mapped), and must meet 12.5 ns with margin, because the
# layout sizes cells but cannot restructure an adder or a counter. The
# uncertainty of synthesis is therefore raised from 0.30 ns to 1.30 ns.
# Reports are timed again at pen_top.sdc.
#
# The synchronous reset fans out to every control register. Its buffer tree
# is built by layout, and the estimate of synthesis counts that tree on the
# raised uncertainty and was missed by it alone, which let synthesis relax
# every other path. The reset is therefore given 0.50 ns of input delay here
# instead of 3.75 ns. The netlist is still timed with 3.75 ns.

set TARGET_UNCERTAINTY 1.30
set TARGET_RESET_DELAY 0.50

set_clock_uncertainty $TARGET_UNCERTAINTY [get_clocks core_clk]
set_input_delay -max $TARGET_RESET_DELAY -clock core_clk [get_ports i_rst_n]
