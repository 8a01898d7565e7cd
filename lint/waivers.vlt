`verilator_config
// ============================================================================
// waivers.vlt : lint waivers, each with its reason
// ============================================================================

// Capacities of units not present in every build stay in the package
lint_off -rule UNUSEDPARAM -file "*/rtl/pen_pkg.sv"

// The scrubber that reads SCRUB_INTERVAL is not built yet
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pen_top.sv" -match "*scrub_interval*"

// Status outputs of the shared FIFO that the scheduler does not need are left open
lint_off -rule PINCONNECTEMPTY -file "*/rtl/pen_sched*.sv" -match "*o_*"
