# ============================================================================
# pen_top_target.sdc : tighter synthesis target for the layout netlist
# ============================================================================

# Read by synthesis after pen_top.sdc, and never by the layout flow. The
# netlist handed to layout is timed as written (ideal clock, wire loads by
# fan-out, cells as mapped), and must meet 12.5 ns with margin, because the
# layout sizes cells but cannot restructure an adder or a counter. The
# uncertainty of synthesis is therefore raised from 0.30 ns to 1.80 ns.
# Reports are timed again at pen_top.sdc.

set TARGET_UNCERTAINTY 1.80

set_clock_uncertainty $TARGET_UNCERTAINTY [get_clocks core_clk]
