# ============================================================================
# pen_axi_rd_issue.sby : read IDs, command split and AR channel
# ============================================================================

[tasks]
prove_id prove
prove_split prove
prove_ar prove
prove_cap prove
cover

[options]
timeout 480
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions pen_pkg.sv pen_axi_arb.sv pen_axi_rd_issue.sv --top pen_axi_rd_issue
read_slang -Wno-undefined-param-override pen_pkg.sv pen_axi_rd_issue_fv.sv --top pen_axi_rd_issue_fv
prep -top pen_axi_rd_issue_fv
# Each full proof keeps one group of properties
prove_id: chformal -remove pen_axi_rd_issue_fv/p_cmd_accept_idle pen_axi_rd_issue_fv/p_alloc_port_busy pen_axi_rd_issue_fv/p_alloc_beats pen_axi_rd_issue_fv/p_alloc_last pen_axi_rd_issue_fv/p_ar_matches_alloc pen_axi_rd_issue_fv/p_ar_stable pen_axi_rd_issue_fv/p_ar_burst_max pen_axi_rd_issue_fv/p_ar_page pen_axi_rd_issue_fv/g_side[*].g_cap.p_side_cap
prove_split: chformal -remove pen_axi_rd_issue_fv/p_alloc_id_free pen_axi_rd_issue_fv/p_ar_id_owned pen_axi_rd_issue_fv/p_busy_owned pen_axi_rd_issue_fv/p_ar_stable pen_axi_rd_issue_fv/p_ar_burst_max pen_axi_rd_issue_fv/p_ar_page pen_axi_rd_issue_fv/g_side[*].g_cap.p_side_cap
prove_ar: chformal -remove pen_axi_rd_issue_fv/p_alloc_id_free pen_axi_rd_issue_fv/p_ar_id_owned pen_axi_rd_issue_fv/p_busy_owned pen_axi_rd_issue_fv/p_cmd_accept_idle pen_axi_rd_issue_fv/p_alloc_port_busy pen_axi_rd_issue_fv/p_alloc_beats pen_axi_rd_issue_fv/p_alloc_last pen_axi_rd_issue_fv/p_ar_matches_alloc pen_axi_rd_issue_fv/g_side[*].g_cap.p_side_cap
prove_cap: chformal -remove pen_axi_rd_issue_fv/p_alloc_id_free pen_axi_rd_issue_fv/p_ar_id_owned pen_axi_rd_issue_fv/p_busy_owned pen_axi_rd_issue_fv/p_cmd_accept_idle pen_axi_rd_issue_fv/p_alloc_port_busy pen_axi_rd_issue_fv/p_alloc_beats pen_axi_rd_issue_fv/p_alloc_last pen_axi_rd_issue_fv/p_ar_matches_alloc pen_axi_rd_issue_fv/p_ar_stable pen_axi_rd_issue_fv/p_ar_burst_max pen_axi_rd_issue_fv/p_ar_page

[files]
../rtl/pen_pkg.sv
../rtl/pen_axi_arb.sv
../rtl/pen_axi_rd_issue.sv
pen_axi_rd_issue_fv.sv
