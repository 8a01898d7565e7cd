// ============================================================================
// pen_axi_fv.f : sources of the AXI master proofs
// ============================================================================
pen_pkg.sv
pen_secded_enc.sv
pen_secded_dec.sv
pen_ram_array.sv
pen_ram_tp.sv
pen_ecc_tp.sv
pen_fifo.sv
pen_axi_arb.sv
pen_axi_rd_issue.sv
pen_axi_rob.sv
pen_axi_wr.sv
pen_axi.sv
pen_sram_2p_model.sv
RM_IHPSG13_2P_64x32_c2.sv
RM_IHPSG13_2P_256x32_c2_bm_bist.sv
RM_IHPSG13_2P_512x32_c2_bm_bist.sv
RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
