pen_pkg.sv
pen_sched_pkg.sv
pen_sched_gen.sv
pen_sched_sva.sv
pen_sched_gen_fv.sv
