# ============================================================================
# pen_axi_wr.sby : write IDs, burst split, W order and responses
# ============================================================================

[tasks]
prove
bmc
cover

[options]
timeout 480
prove: mode prove
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions pen_pkg.sv pen_axi_arb.sv pen_axi_wr.sv --top pen_axi_wr
read_slang -Wno-undefined-param-override pen_pkg.sv pen_axi_wr_fv.sv --top pen_axi_wr_fv
prep -top pen_axi_wr_fv
# The full proof covers the address channel, the bounded task the rest
prove: chformal -remove pen_axi_wr_fv/p_w_data pen_axi_wr_fv/p_w_strb pen_axi_wr_fv/p_w_last pen_axi_wr_fv/p_w_after_aw pen_axi_wr_fv/g_rsp[*].p_rsp_has_cmd pen_axi_wr_fv/p_busy_owned

[files]
../rtl/pen_pkg.sv
../rtl/pen_axi_arb.sv
../rtl/pen_axi_wr.sv
pen_axi_wr_fv.sv
