`verilator_config
// ============================================================================
// waivers.vlt : lint waivers, each with its reason
// ============================================================================

// Capacities of units not present in every build stay in the package
lint_off -rule UNUSEDPARAM -file "*/rtl/pen_pkg.sv"
