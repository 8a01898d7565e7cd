# ============================================================================
# pen_state.sby : beat order, step order and checks of state images
# ============================================================================

[tasks]
bmc
bmc_clean bmc
cover

[options]
timeout 1800
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
~bmc_clean: read_slang -f pen_state_fv.f --top pen_state_fv
bmc_clean: read_slang -f pen_state_fv.f --top pen_state_fv -G CLEAR_AFTER_STOP=0
prep -top pen_state_fv
# A cover task only shows reachability, the proof holds the assertions
cover: chformal -assert -remove
# The neighbour rules are assumed by the harness
chformal -assert -remove */*.e_*

[files]
src/pen_pkg.sv
src/pen_state_pkg.sv
src/pen_fifo.sv
src/pen_xeng_crc128.sv
src/pen_state_load.sv
src/pen_state_save.sv
src/pen_state.sv
src/pen_state_sva.sv
src/pen_state_bind.sv
src/pen_state_fv.sv
src/pen_state_fv.f
