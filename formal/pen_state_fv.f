pen_pkg.sv
pen_state_pkg.sv
pen_fifo.sv
pen_xeng_crc128.sv
pen_state_load.sv
pen_state_save.sv
pen_state.sv
pen_state_sva.sv
pen_state_bind.sv
pen_state_fv.sv
