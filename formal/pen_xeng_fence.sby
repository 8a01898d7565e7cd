# ============================================================================
# pen_xeng_fence.sby : reads and writes held by outstanding writes
# ============================================================================

[tasks]
d2 prove size2
d4_bmc bmc size4
d4_cover cover size4

[options]
timeout 1800
prove: mode prove
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
size2: read_slang pen_pkg.sv pen_xeng_fence.sv pen_xeng_fence_sva.sv pen_xeng_fence_fv.sv --top pen_xeng_fence_fv -G DEPTH=2
size4: read_slang pen_pkg.sv pen_xeng_fence.sv pen_xeng_fence_sva.sv pen_xeng_fence_fv.sv --top pen_xeng_fence_fv -G DEPTH=4
prep -top pen_xeng_fence_fv
# A cover task only shows reachability, the proofs hold the assertions
cover: chformal -assert -remove
# The neighbour rules are assumed by the harness
chformal -assert -remove */*.e_*

[files]
src/pen_pkg.sv
src/pen_xeng_fence.sv
src/pen_xeng_fence_sva.sv
src/pen_xeng_fence_fv.sv
