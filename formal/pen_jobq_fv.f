pen_pkg.sv
pen_jobq_pkg.sv
pen_jobq_fetch.sv
pen_jobq_cpl.sv
pen_jobq_keep.sv
pen_jobq_exec.sv
pen_jobq_overlap.sv
pen_jobq.sv
pen_jobq_sva.sv
pen_jobq_bind.sv
pen_jobq_load_sva.sv
pen_jobq_fv.sv
