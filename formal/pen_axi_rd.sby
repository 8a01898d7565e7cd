# ============================================================================
# pen_axi_rd.sby : read delivery of the AXI master through its buffer
# ============================================================================

[tasks]
bmc
cover

[options]
timeout 480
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
../rtl/pen_pkg.sv
../rtl/pen_secded_enc.sv
../rtl/pen_secded_dec.sv
../rtl/pen_ram_array.sv
../rtl/pen_ram_tp.sv
../rtl/pen_ecc_tp.sv
../rtl/pen_fifo.sv
../rtl/pen_axi_arb.sv
../rtl/pen_axi_rd_issue.sv
../rtl/pen_axi_rob.sv
../rtl/pen_axi_wr.sv
../rtl/pen_axi.sv
../dv/models/pen_sram_2p_model.sv
../dv/models/RM_IHPSG13_2P_64x32_c2.sv
../dv/models/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
../dv/models/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
../dv/models/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
pen_axi_rd_fv.sv
pen_axi_fv.f
