`verilator_config
// ============================================================================
// observe.vlt : CRC check state the testbench reads
// ============================================================================

public_flat_rd -module "pen_xeng_crc" -var "beat_head_valid_r"
public_flat_rd -module "pen_xeng_crc" -var "active_r"
public_flat_rd -module "pen_xeng_crc" -var "lookup_r"
public_flat_rd -module "pen_xeng_crc" -var "i_abort"
