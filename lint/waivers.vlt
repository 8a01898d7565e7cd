`verilator_config
// ============================================================================
// waivers.vlt : lint waivers, each with its reason
// ============================================================================

// Capacities of units not present in every build stay in the package
lint_off -rule UNUSEDPARAM -file "*/rtl/pen_pkg.sv"

// The scrubber that reads SCRUB_INTERVAL is not built yet
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pen_top.sv" -match "*scrub_interval*"

// A unit leaves open the status outputs of pen_fifo that it does not need
lint_off -rule PINCONNECTEMPTY -file "*rtl/*" -match "*'o_empty'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*" -match "*'o_full'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*" -match "*'o_free'*"
