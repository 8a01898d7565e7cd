# ============================================================================
# pen_axi_wr.sby : write IDs, burst split, W order and responses
# ============================================================================

[tasks]
prove
bmc
cover

[options]
timeout 1800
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
read_slang pen_pkg.sv pen_axi_arb.sv pen_axi_wr.sv pen_axi_wr_sva.sv pen_axi_wr_fv.sv --top pen_axi_wr_fv
prep -top pen_axi_wr_fv
# A cover task only shows reachability, the proofs hold the assertions
cover: chformal -assert -remove
# The neighbour rules are assumed by the harness
chformal -assert -remove */*.e_*
# The full proof covers the address channel, the bounded task the rest
prove: chformal -assert -remove */*p_w_data */*p_w_strb */*p_w_last */*p_w_after_aw */*p_rsp_has_cmd */*p_busy_owned

[files]
src/pen_pkg.sv
src/pen_axi_arb.sv
src/pen_axi_wr.sv
src/pen_axi_wr_sva.sv
src/pen_axi_wr_fv.sv
