`verilator_config
// ============================================================================
// waivers.vlt : lint waivers, each with its reason
// ============================================================================

// Capacities of units not present in every build stay in the package
lint_off -rule UNUSEDPARAM -file "*/rtl/pen_pkg.sv"

// A unit leaves open the status outputs of pen_fifo that it does not need
lint_off -rule PINCONNECTEMPTY -file "*rtl/*" -match "*'o_empty'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*" -match "*'o_full'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*" -match "*'o_free'*"

// The profile identity (the low 32 bits of prof_info_t) serves the state
// image checks of hybrid ARQ, so this reader of the slot shape leaves it
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pen_jobq_exec.sv" -match "*'i_prof'[31:0]*"
