# ============================================================================
# mutant_58.eqy : lane compare loop one lane past its end
# ============================================================================

# The unit has no submodules, so both sides are read from its own file and
# the two packages it imports.

[options]
splitnets on

[gold]
read_slang --ignore-assertions gold/pen_pkg.sv gold/pen_gfinv_pkg.sv gold/pen_gfinv_locate.sv --top pen_gfinv_locate
prep -top pen_gfinv_locate
memory_map
opt_clean

[gate]
read_slang --ignore-assertions gate/pen_pkg.sv gate/pen_gfinv_pkg.sv gate/pen_gfinv_locate.sv --top pen_gfinv_locate
prep -top pen_gfinv_locate
memory_map
opt_clean

[strategy sat]
use sat
depth 5
