[tasks]
stable
outstanding
control

[options]
stable: mode prove
stable: depth 2
outstanding: mode prove
outstanding: depth 2
control: mode prove
control: depth 2

[engines]
stable: smtbmc yices
outstanding: smtbmc yices
control: smtbmc yices

[script]
read_slang --ignore-assertions kh_pkg.sv kh_rr_arb.sv kh_fifo.sv kh_axi_m.sv --top kh_axi_m
stable: read_slang -DCHECK_STABLE kh_pkg.sv axi_m_prove.sv --top axi_m_prove
outstanding: read_slang -DCHECK_OUTSTANDING kh_pkg.sv axi_m_prove.sv --top axi_m_prove
control: read_slang -DCHECK_CONTROL kh_pkg.sv axi_m_prove.sv --top axi_m_prove
hierarchy -top axi_m_prove
proc
flatten
connect -nomap -set probe_rd_free u_dut.rd_free_r
connect -nomap -set probe_wr_free u_dut.wr_free_r
control: connect -nomap -set probe_rd_out u_dut.rd_out_r
control: connect -nomap -set probe_wr_out u_dut.wr_out_r
control: connect -nomap -set probe_order_count u_dut.order_count
control: connect -nomap -set probe_order_ready u_dut.order_ready
control: connect -nomap -set probe_wr_pointer u_dut.u_wr_control_arb.pointer_r
check -assert
prep -top axi_m_prove

[files]
../../rtl/pkg/kh_pkg.sv
../../rtl/common/kh_rr_arb.sv
../../rtl/common/kh_fifo.sv
../../rtl/axi_m/kh_axi_m.sv
axi_m_prove.sv
