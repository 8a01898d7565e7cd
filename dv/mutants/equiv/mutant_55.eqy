# ============================================================================
# mutant_55.eqy : reset value of the ring register flag
# ============================================================================

# Both sides wrap pen_regs in pen_regs_apb_env, which passes an access phase
# only in the cycle after a setup phase out of reset. The flag differs from
# reset until the next setup phase, so it and the wrapper's flop are left
# unmatched, and only the ports and the other flops of the unit are matched.
# Each partition then holds both flops, and the proof follows the flag from
# the setup phase that loads it to the access that uses it.

# The sat strategy passed a partition with an unmatched flop whose gate side
# loaded the inverted flag, so these partitions are proved by SymbiYosys.

[options]
splitnets off

[gold]
read_slang --ignore-assertions gold/pen_pkg.sv gold/pen_regs.sv gold/pen_regs_apb_env.sv --top pen_regs_apb_env
prep -top pen_regs_apb_env
flatten
opt_clean

[gate]
read_slang --ignore-assertions gate/pen_pkg.sv gate/pen_regs.sv gate/pen_regs_apb_env.sv --top pen_regs_apb_env
prep -top pen_regs_apb_env
flatten
opt_clean

[match *]
nodefault
gold-nomatch *ring_reg_r
gate-nomatch *ring_reg_r
gold-nomatch *setup_prev_r
gate-nomatch *setup_prev_r
gold-match *_r
gold-match i_*
gold-match o_*

[strategy sby]
use sby
engine smtbmc
depth 5
