// ============================================================================
// pen_jobq_load_bind.sv : binds the loader sample checker into pen_top
// ============================================================================

// The loader's check state is named by its value (ST_CHECK, the third item of
// state_e in pen_codemem_load), because Verilator cannot take an enum item
// through a hierarchical reference in a bind.
bind pen_top pen_jobq_load_sva u_jobq_load_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_load_valid(load_valid),
    .i_load_ready(load_ready),
    .i_load_done (load_done),
    .i_load_check(u_codemem.u_load.state_r == 3'd2),
    .i_ld_state  (u_jobq.ld_state_r)
);
