// ============================================================================
// pen_axi_rd_issue_bind.sv : binds the read issue checker
// ============================================================================

bind pen_axi_rd_issue pen_axi_rd_issue_sva #(
    .PORT_W(PORT_W),
    .LEN_W (LEN_W)
) u_rd_issue_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_rd_req_valid(i_rd_req_valid),
    .i_rd_req      (i_rd_req),
    .i_rd_req_ready(o_rd_req_ready),
    .i_alloc_valid (o_alloc_valid),
    .i_alloc_id    (o_alloc_id),
    .i_alloc_port  (o_alloc_port),
    .i_alloc_beats (o_alloc_beats),
    .i_alloc_last  (o_alloc_last),
    .i_free_valid  (i_free_valid),
    .i_free_id     (i_free_id),
    .i_free_port   (i_free_port),
    .i_arid        (o_arid),
    .i_araddr      (o_araddr),
    .i_arlen       (o_arlen),
    .i_arvalid     (o_arvalid),
    .i_arready     (i_arready),
    .i_busy        (o_busy),
    .i_id_free     (id_free_r),
    .i_held        (held_r),
    .i_cmd_busy    (cmd_busy_r),
    .i_cmd_addr    (cmd_addr_r),
    .i_cmd_left    (cmd_left_r)
);
