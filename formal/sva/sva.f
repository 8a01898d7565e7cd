// ============================================================================
// sva.f : checkers of the formal properties, bound into the units
// ============================================================================
pen_fifo_sva.sv
pen_fifo_bind.sv
pen_axi_rd_issue_sva.sv
pen_axi_rd_issue_bind.sv
pen_axi_wr_sva.sv
pen_axi_wr_bind.sv
pen_xeng_fence_sva.sv
pen_xeng_fence_bind.sv
pen_jobq_sva.sv
pen_jobq_bind.sv
pen_jobq_load_sva.sv
pen_jobq_load_bind.sv
pen_sched_sva.sv
pen_sched_bind.sv
pen_state_sva.sv
pen_state_bind.sv
