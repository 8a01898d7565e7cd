# ============================================================================
# pen_secded.sby : SEC-DED codec, every single and double error
# ============================================================================

[tasks]
w16
w17
w22
w28
w29
w32
w40
w128
w129

[options]
timeout 1800
mode prove
depth 1

[engines]
abc pdr

[script]
w16: read_slang pen_pkg.sv pen_secded_enc.sv pen_secded_dec.sv pen_secded_fv.sv --top pen_secded_fv -G WIDTH=16
w17: read_slang pen_pkg.sv pen_secded_enc.sv pen_secded_dec.sv pen_secded_fv.sv --top pen_secded_fv -G WIDTH=17
w22: read_slang pen_pkg.sv pen_secded_enc.sv pen_secded_dec.sv pen_secded_fv.sv --top pen_secded_fv -G WIDTH=22
w28: read_slang pen_pkg.sv pen_secded_enc.sv pen_secded_dec.sv pen_secded_fv.sv --top pen_secded_fv -G WIDTH=28
w29: read_slang pen_pkg.sv pen_secded_enc.sv pen_secded_dec.sv pen_secded_fv.sv --top pen_secded_fv -G WIDTH=29
w32: read_slang pen_pkg.sv pen_secded_enc.sv pen_secded_dec.sv pen_secded_fv.sv --top pen_secded_fv -G WIDTH=32
w40: read_slang pen_pkg.sv pen_secded_enc.sv pen_secded_dec.sv pen_secded_fv.sv --top pen_secded_fv -G WIDTH=40
w128: read_slang pen_pkg.sv pen_secded_enc.sv pen_secded_dec.sv pen_secded_fv.sv --top pen_secded_fv -G WIDTH=128
w129: read_slang pen_pkg.sv pen_secded_enc.sv pen_secded_dec.sv pen_secded_fv.sv --top pen_secded_fv -G WIDTH=129
prep -top pen_secded_fv

[files]
src/pen_pkg.sv
src/pen_secded_enc.sv
src/pen_secded_dec.sv
src/pen_secded_fv.sv
