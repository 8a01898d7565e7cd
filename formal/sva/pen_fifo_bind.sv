// ============================================================================
// pen_fifo_bind.sv : binds the FIFO checker into every pen_fifo
// ============================================================================

bind pen_fifo pen_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_sva (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (i_flush),
    .i_push  (i_push),
    .i_data  (i_data),
    .i_pop   (i_pop),
    .i_valid (o_valid),
    .i_head  (o_data),
    .i_empty (o_empty),
    .i_full  (o_full),
    .i_free  (o_free),
    .i_mem   (mem_r),
    .i_rd_ptr(rd_ptr_r),
    .i_wr_ptr(wr_ptr_r),
    .i_count (count_r)
);
