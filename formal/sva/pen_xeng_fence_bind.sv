// ============================================================================
// pen_xeng_fence_bind.sv : binds the write fence checker
// ============================================================================

bind pen_xeng_fence pen_xeng_fence_sva u_fence_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_flush),
    .i_rd_check  (i_rd_check),
    .i_rd_start  (i_rd_start),
    .i_rd_end    (i_rd_end),
    .i_wr_check  (i_wr_check),
    .i_wr_start  (i_wr_start),
    .i_wr_end    (i_wr_end),
    .i_hit       (o_hit),
    .i_full      (o_full),
    .i_empty     (o_empty),
    .i_alloc     (i_alloc),
    .i_alloc_cmds(i_alloc_cmds),
    .i_wr_rsp    (i_wr_rsp),
    .i_track     (1'b1)
);
