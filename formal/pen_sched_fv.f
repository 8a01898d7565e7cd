pen_pkg.sv
pen_sched_pkg.sv
pen_fifo.sv
pen_sched_walk.sv
pen_sched_gen.sv
pen_sched_rs.sv
pen_sched_resume_fetch.sv
pen_sched_resume.sv
pen_sched.sv
pen_sched_sva.sv
pen_sched_bind.sv
pen_sched_fv.sv
