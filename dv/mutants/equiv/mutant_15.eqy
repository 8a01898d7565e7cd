# ============================================================================
# mutant_15.eqy : read burst clamp, greater versus greater-or-equal
# ============================================================================

# Both sides are elaborated from the same file lists. The units below
# pen_xeng are unchanged, so they are black boxes matched by instance.

[options]
splitnets on

[gold]
read_slang --ignore-assertions -F gold/pen_top.f -F gold/models.f --top pen_xeng --blackboxed-module pen_fifo --blackboxed-module pen_xeng_fence --blackboxed-module pen_xeng_exec --blackboxed-module pen_xeng_crc --blackboxed-module pen_xeng_gather --blackboxed-module pen_xeng_claim
prep -top pen_xeng
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -F gate/pen_top.f -F gate/models.f --top pen_xeng --blackboxed-module pen_fifo --blackboxed-module pen_xeng_fence --blackboxed-module pen_xeng_exec --blackboxed-module pen_xeng_crc --blackboxed-module pen_xeng_gather --blackboxed-module pen_xeng_claim
prep -top pen_xeng
memory_map
opt_clean

[strategy sat]
use sat
depth 5
