# ============================================================================
# pen_xeng_fifo.sby : symbol engine FIFO order, loss, duplication and count
# ============================================================================

[tasks]
d2 prove size2
d4 prove size4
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
size2: read_slang --ignore-assertions pen_pkg.sv pen_xeng_fifo.sv --top pen_xeng_fifo -G WIDTH=2 -G DEPTH=2
size4: read_slang --ignore-assertions pen_pkg.sv pen_xeng_fifo.sv --top pen_xeng_fifo -G WIDTH=2 -G DEPTH=4
size2: read_slang -Wno-undefined-param-override pen_fifo_track_fv.sv pen_xeng_fifo_fv.sv --top pen_xeng_fifo_fv -G WIDTH=2 -G DEPTH=2
size4: read_slang -Wno-undefined-param-override pen_fifo_track_fv.sv pen_xeng_fifo_fv.sv --top pen_xeng_fifo_fv -G WIDTH=2 -G DEPTH=4
prep -top pen_xeng_fifo_fv

[files]
../rtl/pen_pkg.sv
../rtl/pen_xeng_fifo.sv
pen_fifo_track_fv.sv
pen_xeng_fifo_fv.sv
