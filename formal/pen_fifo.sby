# ============================================================================
# pen_fifo.sby : shared FIFO order, loss, duplication and count
# ============================================================================

[tasks]
d1 prove size1
d3 prove size3
d4 prove size4
d5 prove size5
d8 prove size8
d5_cover cover size5

[options]
timeout 480
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
size1: read_slang --ignore-assertions pen_fifo.sv --top pen_fifo -G WIDTH=2 -G DEPTH=1
size3: read_slang --ignore-assertions pen_fifo.sv --top pen_fifo -G WIDTH=2 -G DEPTH=3
size4: read_slang --ignore-assertions pen_fifo.sv --top pen_fifo -G WIDTH=2 -G DEPTH=4
size5: read_slang --ignore-assertions pen_fifo.sv --top pen_fifo -G WIDTH=2 -G DEPTH=5
size8: read_slang --ignore-assertions pen_fifo.sv --top pen_fifo -G WIDTH=2 -G DEPTH=8
size1: read_slang -Wno-undefined-param-override pen_fifo_track_fv.sv pen_fifo_fv.sv --top pen_fifo_fv -G WIDTH=2 -G DEPTH=1
size3: read_slang -Wno-undefined-param-override pen_fifo_track_fv.sv pen_fifo_fv.sv --top pen_fifo_fv -G WIDTH=2 -G DEPTH=3
size4: read_slang -Wno-undefined-param-override pen_fifo_track_fv.sv pen_fifo_fv.sv --top pen_fifo_fv -G WIDTH=2 -G DEPTH=4
size5: read_slang -Wno-undefined-param-override pen_fifo_track_fv.sv pen_fifo_fv.sv --top pen_fifo_fv -G WIDTH=2 -G DEPTH=5
size8: read_slang -Wno-undefined-param-override pen_fifo_track_fv.sv pen_fifo_fv.sv --top pen_fifo_fv -G WIDTH=2 -G DEPTH=8
prep -top pen_fifo_fv

[files]
../rtl/pen_fifo.sv
pen_fifo_track_fv.sv
pen_fifo_fv.sv
