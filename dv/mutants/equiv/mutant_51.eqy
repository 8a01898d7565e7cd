# ============================================================================
# mutant_51.eqy : label array loop one column past its end
# ============================================================================

# The coefficient RAM and the test FIFO are unchanged, so they are black
# boxes matched by instance.

[options]
splitnets on

[gold]
read_slang --ignore-assertions -F gold/pen_top.f -F gold/models.f --top pen_inact --blackboxed-module pen_ecc_sp --blackboxed-module pen_fifo
prep -top pen_inact
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -F gate/pen_top.f -F gate/models.f --top pen_inact --blackboxed-module pen_ecc_sp --blackboxed-module pen_fifo
prep -top pen_inact
memory_map
opt_clean

[strategy sat]
use sat
depth 5
