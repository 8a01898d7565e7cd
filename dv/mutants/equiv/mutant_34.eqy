# ============================================================================
# mutant_34.eqy : extra prefix step of the dense unit, at eight columns
# ============================================================================

# Both sides are read with INACT_MAX set to 8 by mutant_34.size, so the
# mutant's extra step shifts an 8-bit vector by 8. The whole unit at 128
# columns gave over 6,000 partitions and did not finish in 20 minutes.

[options]
splitnets on

[gold]
read_slang --ignore-assertions gold/pen_pkg.sv gold/pen_dense.sv --top pen_dense
prep -top pen_dense
memory_map
opt_clean

[gate]
read_slang --ignore-assertions gate/pen_pkg.sv gate/pen_dense.sv --top pen_dense
prep -top pen_dense
memory_map
opt_clean

[strategy sat]
use sat
depth 5
