mbx/kh_mbx_pkg.sv
mbx/kh_mbx_ctx.sv
mbx/kh_mbx_dedup.sv
mbx/kh_mbx_pend.sv
mbx/kh_mbx.sv
