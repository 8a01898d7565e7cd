pen_pkg.sv
pen_secded_enc.sv
pen_secded_dec.sv
pen_ram_sp.sv
pen_ram_tp.sv
pen_ecc_sp.sv
pen_ecc_tp.sv
pen_regs.sv
pen_jobq.sv
pen_axi.sv
pen_codemem.sv
pen_peel.sv
pen_sched.sv
pen_xeng.sv
pen_top.sv
