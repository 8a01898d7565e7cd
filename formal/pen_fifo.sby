# ============================================================================
# pen_fifo.sby : shared FIFO order, loss, duplication and count
# ============================================================================

[tasks]
d1 prove size1
d2 prove size2
d3 prove size3
d4 prove size4
d5 prove size5
d6 prove size6
d8 prove size8
d16 prove size16
d32 prove size32
d5_cover cover size5

[options]
timeout 1800
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
size1: read_slang -f pen_fifo_fv.f --top pen_fifo_fv -G DEPTH=1
size2: read_slang -f pen_fifo_fv.f --top pen_fifo_fv -G DEPTH=2
size3: read_slang -f pen_fifo_fv.f --top pen_fifo_fv -G DEPTH=3
size4: read_slang -f pen_fifo_fv.f --top pen_fifo_fv -G DEPTH=4
size5: read_slang -f pen_fifo_fv.f --top pen_fifo_fv -G DEPTH=5
size6: read_slang -f pen_fifo_fv.f --top pen_fifo_fv -G DEPTH=6
size8: read_slang -f pen_fifo_fv.f --top pen_fifo_fv -G DEPTH=8
size16: read_slang -f pen_fifo_fv.f --top pen_fifo_fv -G DEPTH=16
size32: read_slang -f pen_fifo_fv.f --top pen_fifo_fv -G DEPTH=32
prep -top pen_fifo_fv
# A cover task only shows reachability, the proofs hold the assertions
cover: chformal -assert -remove

[files]
src/pen_fifo.sv
src/pen_fifo_sva.sv
src/pen_fifo_bind.sv
src/pen_fifo_fv.sv
src/pen_fifo_fv.f
