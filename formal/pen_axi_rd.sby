# ============================================================================
# pen_axi_rd.sby : read delivery of the AXI master through its buffer
# ============================================================================

[tasks]
bmc
cover

[options]
timeout 1800
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 14

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --ignore-assertions -f pen_axi_fv.f --top pen_axi
read_slang -Wno-undefined-param-override pen_pkg.sv pen_axi_rd_fv.sv --top pen_axi_rd_fv
prep -top pen_axi_rd_fv

[files]
src/pen_pkg.sv
src/pen_secded_enc.sv
src/pen_secded_dec.sv
src/pen_ram_array.sv
src/pen_ram_tp.sv
src/pen_ecc_tp.sv
src/pen_fifo.sv
src/pen_axi_arb.sv
src/pen_axi_rd_issue.sv
src/pen_axi_rob.sv
src/pen_axi_wr.sv
src/pen_axi.sv
src/pen_sram_2p_model.sv
src/RM_IHPSG13_2P_64x32_c2.sv
src/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
src/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
src/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
src/pen_axi_rd_fv.sv
src/pen_axi_fv.f
