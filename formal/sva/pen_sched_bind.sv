// ============================================================================
// pen_sched_bind.sv : binds the data-phase program checker
// ============================================================================

bind pen_sched pen_sched_sva u_sched_sva (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_job     (i_job),
    .i_start   (i_start),
    .i_phase   (i_phase),
    .i_done    (o_done),
    .i_op_valid(o_op_valid),
    .i_op      (o_op)
);
