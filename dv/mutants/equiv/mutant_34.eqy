# ============================================================================
# mutant_34.eqy : prefix OR span bound, less versus less-or-equal
# ============================================================================

[options]
splitnets on

[gold]
read_slang --ignore-assertions -F gold/pen_top.f -F gold/models.f --top pen_dense
prep -top pen_dense
opt_clean

[gate]
read_slang --ignore-assertions -F gate/pen_top.f -F gate/models.f --top pen_dense
prep -top pen_dense
opt_clean

[strategy sat]
use sat
depth 5
