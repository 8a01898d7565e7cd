# ============================================================================
# pen_axi_rd_issue.sby : read IDs, side cap, command split and AR channel
# ============================================================================

[tasks]
prove_id prove
prove_cap prove
prove_split prove
prove_ar prove
cover

[options]
timeout 1800
prove: mode prove
prove_cap: depth 2
prove_split: depth 2
cover: mode cover
cover: depth 40

[engines]
prove_cap: smtbmc bitwuzla
prove_id: abc pdr
# The split group was proved by pdr, whose time swung with the load because
# sby turns on its anytime schedule, which gives each property a slice of
# wall-clock time. With the helpers h_split_* it is inductive at a depth of
# 2, which takes the same steps in every run (doc/formal.rst section 2).
prove_split: smtbmc yices
prove_ar: abc pdr
cover: smtbmc yices

[script]
read_slang -f pen_axi_rd_issue_fv.f --top pen_axi_rd_issue_fv
prep -top pen_axi_rd_issue_fv
# A cover task only shows reachability, the proofs hold the assertions
cover: chformal -assert -remove
# Each full proof keeps one group of properties. The neighbour rules are
# assumed by the harness, so their assertions are dropped.
prove_id: chformal -assert -remove */*.e_* */*p_cap_* */*h_cap_* */*p_split_* */*h_split_* */*p_ar_*
prove_cap: chformal -assert -remove */*.e_* */*p_id_busy_owned */*p_split_* */*h_split_* */*p_ar_*
prove_split: chformal -assert -remove */*.e_* */*p_id_* */*p_cap_* */*h_cap_* */*p_ar_*
prove_ar: chformal -assert -remove */*.e_* */*p_id_* */*p_cap_* */*h_cap_* */*p_split_* */*h_split_*

[files]
src/pen_pkg.sv
src/pen_axi_arb.sv
src/pen_axi_rd_issue.sv
src/pen_axi_rd_issue_sva.sv
src/pen_axi_rd_issue_bind.sv
src/pen_axi_rd_issue_fv.sv
src/pen_axi_rd_issue_fv.f
