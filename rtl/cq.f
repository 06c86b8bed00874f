cq/kh_cq_pkg.sv
cq/kh_cq_regs.sv
cq/kh_cq_ctx.sv
cq/kh_cq.sv
