pen_pkg.sv
pen_peel_pkg.sv
pen_sched_pkg.sv
pen_jobq_pkg.sv
pen_gfinv_pkg.sv
pen_state_pkg.sv
pen_fifo.sv
pen_secded_enc.sv
pen_secded_dec.sv
pen_ram_array.sv
pen_ram_sp.sv
pen_ram_tp.sv
pen_ecc_sp.sv
pen_ecc_tp.sv
pen_regs.sv
pen_jobq_fetch.sv
pen_jobq_keep.sv
pen_jobq_exec.sv
pen_jobq_cpl.sv
pen_jobq_overlap.sv
pen_jobq.sv
pen_axi_arb.sv
pen_axi_rd_issue.sv
pen_axi_rob.sv
pen_axi_wr.sv
pen_axi.sv
pen_codemem_load.sv
pen_codemem_lookup.sv
pen_scrub.sv
pen_codemem.sv
pen_dense.sv
pen_peel_chk.sv
pen_peel_var.sv
pen_peel_queue.sv
pen_peel_intake.sv
pen_peel_lookup.sv
pen_peel_cursor.sv
pen_peel_elim.sv
pen_peel_resid.sv
pen_peel_label.sv
pen_peel_lram.sv
pen_peel_locate.sv
pen_peel_resume.sv
pen_peel.sv
pen_inact.sv
pen_sched_walk.sv
pen_sched_gen.sv
pen_sched_rs.sv
pen_sched_resume_fetch.sv
pen_sched_resume.sv
pen_sched.sv
pen_gfinv_locate.sv
pen_gfinv.sv
pen_xeng_crc128.sv
pen_xeng_claim.sv
pen_xeng_crc.sv
pen_xeng_lane.sv
pen_xeng_fence.sv
pen_xeng_gather.sv
pen_xeng_exec.sv
pen_xeng.sv
pen_state_load.sv
pen_state_save.sv
pen_state.sv
pen_top.sv
