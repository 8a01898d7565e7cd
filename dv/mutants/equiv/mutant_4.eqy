# ============================================================================
# mutant_4.eqy : bitmap beat kept instead of cleared on an error
# ============================================================================

# The beat flag of the gate differs only while the error flags are set, and
# every reader of the flag is masked by them (intake_idle itself differs, but
# the state machine reads it only without an error). The flags and
# intake_idle are therefore left unmatched, so the partitions that read them
# carry their state, and PDR proves the equivalence from reset. The units below pen_peel are unchanged
# and are black boxes matched by instance.

[options]
splitnets on

[gold]
read_slang --ignore-assertions -F gold/pen_top.f -F gold/models.f --top pen_peel --blackboxed-module pen_peel_chk --blackboxed-module pen_peel_var --blackboxed-module pen_ecc_sp
prep -top pen_peel
opt_clean

[gate]
read_slang --ignore-assertions -F gate/pen_top.f -F gate/models.f --top pen_peel --blackboxed-module pen_peel_chk --blackboxed-module pen_peel_var --blackboxed-module pen_ecc_sp
prep -top pen_peel
opt_clean

[match pen_peel]
gold-nomatch beat_valid_r
gate-nomatch beat_valid_r
gold-nomatch beat_valid_nxt
gate-nomatch beat_valid_nxt
gold-nomatch bus_err_r
gate-nomatch bus_err_r
gold-nomatch bus_err_nxt
gate-nomatch bus_err_nxt
gold-nomatch ecc_err_r
gate-nomatch ecc_err_r
gold-nomatch ecc_err_nxt
gate-nomatch ecc_err_nxt
gold-nomatch err
gate-nomatch err
gold-nomatch intake_idle
gate-nomatch intake_idle

# The error flags reach the partition boundary as the summary bits, which
# would cut them loose, so their readers and the beat readers share one
# partition.
[collect pen_peel]
group /o_sum\[[01]\]|intake_go|var_init_valid|o_rd_rsp_ready|rd_beat_take|state_nxt\[[0-9]\]/

[strategy pdr]
use sby
engine abc pdr
