pen_fifo.sv
pen_fifo_sva.sv
pen_fifo_bind.sv
pen_fifo_fv.sv
