pen_pkg.sv
pen_axi_arb.sv
pen_axi_rd_issue.sv
pen_axi_rd_issue_sva.sv
pen_axi_rd_issue_bind.sv
pen_axi_rd_issue_fv.sv
