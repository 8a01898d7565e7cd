`verilator_config
// ============================================================================
// preload.vlt : counter flops the testbench may deposit into
// ============================================================================

public_flat_rw -module "pen_regs" -var "stat_r"
