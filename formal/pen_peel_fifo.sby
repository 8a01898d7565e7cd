# ============================================================================
# pen_peel_fifo.sby : peeling FIFO order, loss, duplication and count
# ============================================================================

[tasks]
d3 prove size3
d4 prove size4
d8 prove size8
d4_cover cover size4

[options]
timeout 480
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
size3: read_slang --ignore-assertions pen_pkg.sv pen_peel_fifo.sv --top pen_peel_fifo -G WIDTH=2 -G DEPTH=3
size4: read_slang --ignore-assertions pen_pkg.sv pen_peel_fifo.sv --top pen_peel_fifo -G WIDTH=2 -G DEPTH=4
size8: read_slang --ignore-assertions pen_pkg.sv pen_peel_fifo.sv --top pen_peel_fifo -G WIDTH=2 -G DEPTH=8
size3: read_slang -Wno-undefined-param-override pen_fifo_track_fv.sv pen_peel_fifo_fv.sv --top pen_peel_fifo_fv -G WIDTH=2 -G DEPTH=3
size4: read_slang -Wno-undefined-param-override pen_fifo_track_fv.sv pen_peel_fifo_fv.sv --top pen_peel_fifo_fv -G WIDTH=2 -G DEPTH=4
size8: read_slang -Wno-undefined-param-override pen_fifo_track_fv.sv pen_peel_fifo_fv.sv --top pen_peel_fifo_fv -G WIDTH=2 -G DEPTH=8
prep -top pen_peel_fifo_fv

[files]
../rtl/pen_pkg.sv
../rtl/pen_peel_fifo.sv
pen_fifo_track_fv.sv
pen_peel_fifo_fv.sv
