[tasks]
publish

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -U SYNTHESIS --ignore-assertions kh_pkg.sv kh_mbx_pkg.sv kh_mbx_pend.sv -G NUM_SETS=4 -G NUM_PEND=4 --top kh_mbx_pend
read_slang kh_pkg.sv kh_mbx_pkg.sv mbx_prove.sv --top mbx_prove
hierarchy -top mbx_prove
proc
flatten
connect -nomap -set probe_publish_index u_dut.publish_index
connect -nomap -set probe_nack_index u_dut.nack_index
check -assert
prep -top mbx_prove

[files]
../../rtl/pkg/kh_pkg.sv
../../rtl/mbx/kh_mbx_pkg.sv
../../rtl/mbx/kh_mbx_pend.sv
mbx_prove.sv
