mbx/kh_mbx_pkg.sv
mbx/kh_mbx_ctx.sv
mbx/kh_mbx_ptr.sv
mbx/kh_mbx_dedup.sv
mbx/kh_mbx_poison.sv
mbx/kh_mbx_pend.sv
mbx/kh_mbx_ans.sv
mbx/kh_mbx_quiet.sv
mbx/kh_mbx_ecc.sv
mbx/kh_mbx_wr.sv
mbx/kh_mbx.sv
