`verilator_config
// ============================================================================
// exclusions.vlt : RTL left out of line and branch coverage
// ============================================================================

// ============================================================================
// Simulation-only code
// ============================================================================

// Each range is an `ifndef SYNTHESIS region, from the `ifndef to its
// `endif. Synthesis never sees it: assertion helper logic, the bit-flip
// DPI access of the RAM arrays and their random power-up fill.
coverage_off -file "*rtl/pen_jobq.sv" -lines 551-626
coverage_off -file "*rtl/pen_jobq_cpl.sv" -lines 239-268
coverage_off -file "*rtl/pen_jobq_exec.sv" -lines 341-388
coverage_off -file "*rtl/pen_jobq_fetch.sv" -lines 283-333
coverage_off -file "*rtl/pen_ram_array.sv" -lines 30-63
coverage_off -file "*rtl/pen_ram_sp.sv" -lines 104-120
coverage_off -file "*rtl/pen_ram_sp.sv" -lines 151-153
coverage_off -file "*rtl/pen_ram_sp.sv" -lines 201-205
coverage_off -file "*rtl/pen_ram_tp.sv" -lines 84-100
coverage_off -file "*rtl/pen_ram_tp.sv" -lines 131-133
coverage_off -file "*rtl/pen_ram_tp.sv" -lines 233-237
coverage_off -file "*rtl/pen_regs.sv" -lines 499-556

// ============================================================================
// Functions run only at elaboration
// ============================================================================

// Each range is one constant function that forms a localparam and is called
// by no run-time statement, so its points can never count.

// pen_ram_sp: macro_depth, macro_width, macro_area, macro_cost, best_macro
coverage_off -file "*rtl/pen_ram_sp.sv" -lines 38-92

// pen_ram_tp: macro_depth, macro_area, macro_cost, best_macro
coverage_off -file "*rtl/pen_ram_tp.sv" -lines 35-73

// pen_secded_enc: hamming_masks
coverage_off -file "*rtl/pen_secded_enc.sv" -lines 20-35

// pen_secded_dec: data_positions, hamming_masks
coverage_off -file "*rtl/pen_secded_dec.sv" -lines 22-46

// pen_regs: stat_addr, which places the counters in the register map
coverage_off -file "*rtl/pen_regs.sv" -lines 96-105
